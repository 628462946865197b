# =============================================================================
# rx.py : receive framer model and line LLR stimulus
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import tx
from .hexio import hex_from_bits
from .rx_channel import awgn_llrs, clean_llrs, random_llrs

# -----------------------------------------------------------------------------
# Frame geometry
# -----------------------------------------------------------------------------
BEAT_W = tx.BEAT_W
FRAME_BEATS = tx.FRAME_BEATS
FRAME_POSITIONS = FRAME_BEATS * BEAT_W
FAW_OFFSET = int(tx.DATA_POSITIONS[0])           # 8
FAW_SPAN = FAW_OFFSET + tx.FAW_W                 # LLRs from q up to the last FAW LLR
LANE_BEAT = tx.DATA_PER_BEAT // 2                # 496
FIRST_FEC = tx.DATA_PER_BEAT - tx.PAD_END        # 160
HISTORY_ROWS = tx.SPAN                           # rows R0 to R0+20 flagged
ROW_INFO_BITS = 2 * tx.B * tx.INFO_PER_ROW       # 3552 information bits per row pair

# At the ports a flush may drop the frame beats that completed fewer than 6
# cycles before the loss. The framer's own rule is exact (a beat not yet
# presented when the loss is decided is dropped), and only its testbench can
# apply it, because it needs the latencies of the design.
LOSS_MARGIN = 6

PILOT_POSITIONS = np.array([tx.SYMBOL_W * s + b for s in tx.PILOT_SYMBOLS for b in range(8)])


@dataclass
class FramerConfig:
    lock_count: int = 2
    loss_count: int = 3
    faw_tolerance: int = 12
    pilot_window: int = 16
    pilot_threshold: int = 128
    los_timeout: int = 256
    loopback: bool = False

    def align_word(self):
        return (self.lock_count & 0xF) | (self.loss_count & 0xF) << 8 | \
            (self.faw_tolerance & 0x7F) << 16

    def pilot_word(self):
        return (self.pilot_window & 0xFF) | (self.pilot_threshold & 0xFFF) << 16


# =============================================================================
# Stimulus
# =============================================================================
@dataclass
class Stimulus:
    """Cycle-by-cycle input of the receive direction.

    run, valid and beat hold one entry per cycle; beat is the index into
    llr (or loop_bits with loopback) of the beat offered in that cycle, or -1.
    """
    run: np.ndarray
    valid: np.ndarray
    beat: np.ndarray
    llr: np.ndarray
    loop_bits: np.ndarray = None
    notes: list = field(default_factory=list)


def tx_line_bits(frames, rng):
    """Line bits of `frames` frames from random host beats, and the host beats."""
    host = rng.integers(0, 2, size=(frames * tx.FRAME_HOST_BEATS, BEAT_W), dtype=np.uint8)
    return tx.TxModel(frames).run(host), host


class LineStream:
    """Flat LLR stream of the line with impairments placed by stream position.

    Positions of every impairment refer to the stream before any slip, so
    slips are applied last and from the highest position down.
    """

    def __init__(self, line_bits, start, rng, esn0_db=None, metric="exact"):
        bits = np.asarray(line_bits, dtype=np.uint8).reshape(-1)
        self.bits = bits[start:]
        self.rng = rng
        if esn0_db is None:
            self.llr = clean_llrs(bits)[start:]
        else:
            self.llr = awgn_llrs(bits, esn0_db, rng, metric=metric)[start:]
        self.slips = []
        self.start = start

    def frame_start(self, frame):
        """Stream position of the first LLR of line frame `frame`."""
        return frame * FRAME_POSITIONS - self.start

    def zero(self, position, length):
        self.llr[position:position + length] = 0

    def randomise(self, position, length):
        self.llr[position:position + length] = random_llrs(
            self.llr[position:position + length].shape, self.rng)

    def faw_errors(self, frame, flipped, zeroed):
        """Flip the sign of `flipped` FAW LLRs and zero `zeroed` more."""
        base = self.frame_start(frame) + FAW_OFFSET
        picks = self.rng.permutation(tx.FAW_W)[:flipped + zeroed]
        for number, bit in enumerate(picks):
            position = base + int(bit)
            if number < flipped:
                self.llr[position] = 15 if tx.FAW_BITS[bit] else -15
            else:
                self.llr[position] = 0

    def slip(self, position, amount):
        """Insert `amount` random LLRs at `position`, or drop -amount LLRs."""
        self.slips.append((position, amount))

    def beats(self):
        llr = self.llr
        for position, amount in sorted(self.slips, reverse=True):
            if amount > 0:
                extra = random_llrs((amount,), self.rng, low=-15)
                llr = np.concatenate([llr[:position], extra, llr[position:]])
            else:
                llr = np.concatenate([llr[:position], llr[position - amount:]])
        count = len(llr) // BEAT_W
        return llr[:count * BEAT_W].reshape(count, BEAT_W)


def schedule(beats, rng, lead=8, tail=40, gap_percent=0, gap_max=3, idle=None, stop=8):
    """Cycle schedule: lead cycles, beats with random gaps and explicit idle
    runs (idle maps a beat index to idle cycles before it), a tail, then stop
    cycles with run low."""
    idle = idle or {}
    run, valid, beat = [], [], []

    def emit(r, v, b):
        run.append(r)
        valid.append(v)
        beat.append(b)

    for _ in range(lead):
        emit(1, 0, -1)
    for index in range(beats):
        for _ in range(idle.get(index, 0)):
            emit(1, 0, -1)
        if gap_percent and rng.integers(0, 100) < gap_percent:
            for _ in range(int(rng.integers(1, gap_max + 1))):
                emit(1, 0, -1)
        emit(1, 1, index)
    for _ in range(tail):
        emit(1, 0, -1)
    for _ in range(stop):
        emit(0, 0, -1)
    return (np.array(run, dtype=np.uint8), np.array(valid, dtype=np.uint8),
            np.array(beat, dtype=np.int64))


# =============================================================================
# Framer model
# =============================================================================
def faw_mismatches(stream, faw_bits=tx.FAW_BITS):
    """Mismatch count of the FAW for every stream position q that is complete."""
    count = len(stream) - FAW_SPAN + 1
    if count <= 0:
        return np.zeros(0, dtype=np.int16)
    nonpositive = (stream <= 0).astype(np.int16)
    nonnegative = (stream >= 0).astype(np.int16)
    total = np.zeros(count, dtype=np.int16)
    for bit in range(tx.FAW_W):
        source = nonnegative if faw_bits[bit] else nonpositive
        start = FAW_OFFSET + bit
        total += source[start:start + count]
    return total


@dataclass
class OutBeat:
    cycle: int
    first: int
    lanes: np.ndarray
    lock: int
    frame_beat: int
    optional: bool = False


@dataclass
class Event:
    kind: str
    cycle: int
    cause: str = ""
    position: int = -1


class FramerModel:
    """Lock, loss, LOS, flush and the realigned lane output of yf_rxfrm.

    Every output carries the cycle of the input that decides it (the line
    beat that completes a FAW or a frame beat, or the idle cycle of a
    timeout). The design adds a fixed latency per kind of output.
    """

    faw_bits = tx.FAW_BITS

    def __init__(self, config):
        self.config = config
        self.lock_count = max(1, config.lock_count)
        self.loss_count = max(1, config.loss_count)
        self.pilot_bits = tx.pilot_bits()[:, PILOT_POSITIONS].astype(np.int8)
        self.beats = []
        self.events = []
        self.locks = []
        self.locked_cycles = 0

    # -------------------------------------------------------------------------
    # Segment state
    # -------------------------------------------------------------------------
    def _restart(self):
        self.locked = False
        self.candidate = None
        self.candidate_matches = 0
        self.cursor = 0
        self.match_index = 0
        self.low_cycles = 0

    def _lock(self, position, cycle, beat):
        self.locked = True
        self.lock_position = position
        self.expected = position + FRAME_POSITIONS
        self.misses = 0
        self.grid = position
        self.frame_beat = 0
        self.window_beats = 0
        self.window_bad = 0
        self.candidate = None
        self.lock_id = len(self.locks)
        self.locks.append(dict(position=position, cycle=cycle, beat=beat,
                               offset=position % BEAT_W))
        self.events.append(Event("lock", cycle, position=position))

    def _end_lock(self, cause, cycle, line_beat):
        """Loss of lock or LOS with its flush. Beats of the lock that complete
        in the last LOSS_MARGIN cycles before the deciding line beat are
        optional at the ports."""
        self.locked = False
        kind = "los" if cause in ("pilot", "timeout") else "loss"
        self.events.append(Event(kind, cycle, cause))
        self.events.append(Event("flush", cycle, cause))
        self.locks[self.lock_id].update(end=cause, end_cycle=cycle)
        for out in reversed(self.beats):
            if out.lock != self.lock_id:
                break
            if line_beat is not None and out.cycle > cycle - LOSS_MARGIN:
                out.optional = True
        if kind == "los":
            self.candidate = None

    # -------------------------------------------------------------------------
    # Processing of one line beat
    # -------------------------------------------------------------------------
    def _next_faw(self):
        options = []
        while self.match_index < len(self.matches) and self.matches[self.match_index] < self.cursor:
            self.match_index += 1
        if self.match_index < len(self.matches):
            options.append(int(self.matches[self.match_index]))
        if self.candidate is not None and self.candidate_check >= self.cursor:
            options.append(self.candidate_check)
        if self.locked and self.expected >= self.cursor:
            options.append(self.expected)
        return min(options) if options else None

    def _faw(self, q, cycle, line_beat):
        match = self.mismatch[q] <= self.config.faw_tolerance
        self.cursor = q + 1
        if self.locked and q == self.expected:
            self.expected += FRAME_POSITIONS
            self.misses = 0 if match else self.misses + 1
            if self.misses >= self.loss_count:
                self._end_lock("faw", cycle, line_beat)
            return
        if self.candidate is not None and q == self.candidate_check:
            if not match:
                self.candidate = None
                return
            self.candidate_matches += 1
            if self.candidate_matches >= self.lock_count:
                if self.locked:
                    self._end_lock("replace", cycle, line_beat)
                self._lock(q, cycle, line_beat)
            else:
                self.candidate_check += FRAME_POSITIONS
            return
        if match and self.candidate is None:
            if self.lock_count <= 1:
                if self.locked:
                    self._end_lock("replace", cycle, line_beat)
                self._lock(q, cycle, line_beat)
            else:
                self.candidate = q
                self.candidate_matches = 1
                self.candidate_check = q + FRAME_POSITIONS

    def _frame_beat(self, cycle, line_beat):
        start = self.grid
        index = self.frame_beat
        data = self.stream[start + tx.DATA_POSITIONS]
        fec = data[tx.PAD_END:] if index == 0 else data
        lanes = np.zeros((2, LANE_BEAT), dtype=np.int8)
        lanes[:, :len(fec) // 2] = tx.lanes_from_fec(fec)
        self.beats.append(OutBeat(cycle, int(index == 0), lanes, self.lock_id, index))

        pilots = self.stream[start + PILOT_POSITIONS]
        expected = self.pilot_bits[index]
        bad = (pilots == 0) | ((pilots < 0) != (expected == 1))
        self.window_bad += int(bad.sum())
        self.window_beats += 1
        self.grid += BEAT_W
        self.frame_beat = (index + 1) % FRAME_BEATS
        if self.window_bad >= self.config.pilot_threshold:
            self._end_lock("pilot", cycle, line_beat)
        elif self.window_beats >= self.config.pilot_window:
            self.window_beats = 0
            self.window_bad = 0

    def _line_beat(self, line_beat, cycle):
        end = BEAT_W * (line_beat + 1)
        while True:
            q = self._next_faw()
            faw_done = q + FAW_SPAN if q is not None and q + FAW_SPAN <= end else None
            beat_done = self.grid + BEAT_W if self.locked and self.grid + BEAT_W <= end else None
            if faw_done is None and beat_done is None:
                return
            if beat_done is not None and (faw_done is None or beat_done < faw_done):
                self._frame_beat(cycle, line_beat)
            else:
                self._faw(q, cycle, line_beat)

    # -------------------------------------------------------------------------
    # Whole run
    # -------------------------------------------------------------------------
    def run(self, stimulus):
        cfg = self.config
        source = stimulus.loop_bits if cfg.loopback else stimulus.llr
        cycles = len(stimulus.run)
        cycle = 0
        previous_run = 0
        while cycle < cycles:
            if not stimulus.run[cycle]:
                if previous_run:
                    self.events.append(Event("flush", cycle, "stop"))
                    if self.locked:
                        self.locks[self.lock_id].update(end="stop", end_cycle=cycle)
                    self.locked = False
                    for out in reversed(self.beats):
                        if out.cycle <= cycle - LOSS_MARGIN:
                            break
                        out.optional = True
                previous_run = 0
                cycle += 1
                continue

            # one run segment
            end = cycle
            while end < cycles and stimulus.run[end]:
                end += 1
            taken = [int(stimulus.beat[c]) for c in range(cycle, end) if stimulus.valid[c]]
            beats = np.asarray(source)[taken] if taken else np.zeros((0, BEAT_W))
            if cfg.loopback:
                beats = clean_llrs(beats)
            stream = np.asarray(beats, dtype=np.int8).reshape(-1).copy()
            stream[stream == -16] = -15
            self.stream = stream
            self.mismatch = faw_mismatches(stream, self.faw_bits)
            self.matches = np.flatnonzero(self.mismatch <= cfg.faw_tolerance)
            self._restart()

            line_beat = 0
            for c in range(cycle, end):
                if self.locked:
                    self.locked_cycles += 1
                if stimulus.valid[c]:
                    self.low_cycles = 0
                    self._line_beat(line_beat, c)
                    line_beat += 1
                else:
                    self.low_cycles += 1
                    if self.locked and cfg.los_timeout and self.low_cycles >= cfg.los_timeout:
                        self._end_lock("timeout", c, None)
            previous_run = 1
            cycle = end
        return self

    # -------------------------------------------------------------------------
    # Summaries
    # -------------------------------------------------------------------------
    def counts(self):
        result = {}
        for event in self.events:
            key = event.kind if event.kind != "flush" else "flush_" + event.cause
            result[key] = result.get(key, 0) + 1
        return result


# =============================================================================
# File formats of the testbenches
# =============================================================================
def llr_words(llr):
    """(n, 1024) LLRs to hex words of llr_beat_t, LLR i in bits 5i to 5i+4."""
    llr = np.asarray(llr, dtype=np.int8)
    bits = np.unpackbits((llr & 0x1F).astype(np.uint8)[..., None], axis=-1,
                         bitorder="little")[..., :5]
    return hex_from_bits(bits.reshape(llr.shape[0], -1))


def lane_words(lanes):
    """(n, 2, 496) lane LLRs to hex words of brd_lane_llr_t."""
    lanes = np.asarray(lanes, dtype=np.int8)
    return llr_words(lanes.reshape(lanes.shape[0], -1))


def beat_words(bits):
    return hex_from_bits(np.asarray(bits, dtype=np.uint8))


# =============================================================================
# Host beats of a lock
# =============================================================================
def host_beat_rows():
    """First and last block row holding bits of each host beat of a frame."""
    first = np.arange(tx.FRAME_HOST_BEATS) * BEAT_W // ROW_INFO_BITS
    last = (np.arange(tx.FRAME_HOST_BEATS) * BEAT_W + BEAT_W - 1) // ROW_INFO_BITS
    return first, last


def history_flags():
    """Host beats of the first frame of a lock that hold rows R0 to R0+20."""
    first, _ = host_beat_rows()
    return first < HISTORY_ROWS


def host_beat_last_position():
    """Frame-relative line position of the last information bit of each host beat."""
    info = np.arange(tx.FRAME_INFO_BITS)
    lane = info % 2
    m = info // 2
    pair = m // tx.LANE_INFO_PER_PAIR
    row = (m % tx.LANE_INFO_PER_PAIR) // tx.INFO_PER_ROW
    column = m % tx.INFO_PER_ROW
    coded = pair * tx.LANE_CODED_PER_PAIR + row * tx.N + column
    data = tx.PAD_END + tx.fec_position(lane, coded)
    position = (data // tx.DATA_PER_BEAT) * BEAT_W + tx.DATA_POSITIONS[data % tx.DATA_PER_BEAT]
    return position.reshape(tx.FRAME_HOST_BEATS, BEAT_W).max(axis=1)
