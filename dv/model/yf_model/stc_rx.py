# =============================================================================
# stc_rx.py : staircase receive model at the host port
# =============================================================================

import importlib.util
import os
import sys
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import rx_counters, stc, stc_dec, stc_dec_rx, tx
from .rx_channel import awgn_llrs

_MODEL_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
_ROOT = os.path.dirname(os.path.dirname(_MODEL_DIR))
if _MODEL_DIR not in sys.path:
    sys.path.insert(0, _MODEL_DIR)

import yf_stc_win_check as window_schedule  # noqa: E402

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
BEAT_W = tx.BEAT_W
FRAME_BEATS = stc.FRAME_BEATS
FRAME_POSITIONS = FRAME_BEATS * BEAT_W
FRAME_HOST_BEATS = stc.FRAME_HOST_BEATS
BLOCKS = stc.BLOCKS_PER_FRAME
ROWS = stc.ROWS
COLUMNS = stc.COLUMNS
INFO_COLUMNS = stc.INFO_COLUMNS
BLOCK_BITS = stc.BLOCK_BITS
BLOCK_INFO_BITS = stc.BLOCK_INFO_BITS
HOST_PER_BLOCK = BLOCK_INFO_BITS // BEAT_W
TILE = 16
TILE_ROWS = ROWS // TILE
WORDS = stc.INNER_WORDS
HAM_N = stc.HAM_N
HAM_K = stc.HAM_K
LAST_STAIRCASE_BIT = stc.STAIRCASE_BITS - 1
LLR_MAX = 15

LATENCY_LIMIT = 2304
RECOVERY_FRAMES = 4

# The schedule of the window is built for this many blocks beyond those of a
# lock, because the schedule model leaves the last blocks of its run without
# decodes, which moves their egress reads.
SCHEDULE_MARGIN = 16

assert HOST_PER_BLOCK * BEAT_W == BLOCK_INFO_BITS


# =============================================================================
# Framer of the receive direction
# =============================================================================
# The staircase framer model of the framer unit tests is reused, with the
# frame start events of the counter model.
def _load_framer_models():
    path = os.path.join(_ROOT, "dv", "unit", "yf_rxfrm", "gen_vectors.py")
    spec = importlib.util.spec_from_file_location("yf_rxfrm_vectors", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


_framer = _load_framer_models()


class StcFramer(rx_counters.CountingFramer, _framer.StcFramerModel):
    """Staircase framer that records the frame starts of CNT_RX_FRAMES.

    Every frame beat carries in `lanes` the inner codewords it completes, pad
    message bits at +15, and in `word` the frame number of the first.
    """


class ModeFramer(_framer.StcModeFramerModel):
    """Framer that swaps between the braided and the staircase search at every
    change of CTRL.MODE, starting in the mode given. It records the frame
    starts of CNT_RX_FRAMES like rx_counters.CountingFramer, whose _faw the
    staircase search does not reach."""

    def __init__(self, config, changes, staircase):
        super().__init__(config, changes)
        self.staircase = staircase
        self.lock_modes = []
        self.frame_starts = []

    def _lock(self, position, cycle, beat):
        super()._lock(position, cycle, beat)
        self.lock_modes.append("staircase" if self.staircase else "braided")
        self.frame_starts.append(cycle)

    def _faw(self, q, cycle, line_beat):
        checked = self.locked and q == self.expected
        locks = len(self.locks)
        super()._faw(q, cycle, line_beat)
        if checked and self.locked and len(self.locks) == locks:
            self.frame_starts.append(cycle)


# =============================================================================
# Positions in a frame
# =============================================================================
def line_position_of_data(data_bit):
    """Frame-relative line position of data bit `data_bit`."""
    data_bit = np.asarray(data_bit)
    return (data_bit // tx.DATA_PER_BEAT) * BEAT_W + tx.DATA_POSITIONS[data_bit % tx.DATA_PER_BEAT]


def line_position_of_staircase(bit):
    """Frame-relative line position of staircase (or pad) bit `bit`."""
    bit = np.asarray(bit)
    return line_position_of_data(stc.FEC_START + HAM_N * (bit // HAM_K) + bit % HAM_K)


def staircase_of_info(info):
    """Staircase bit of scrambled information bit `info` of a frame."""
    info = np.asarray(info)
    block, rest = np.divmod(info, BLOCK_INFO_BITS)
    row, column = np.divmod(rest, INFO_COLUMNS)
    return block * BLOCK_BITS + row * COLUMNS + column


@lru_cache(maxsize=None)
def host_beat_rows():
    """Block, first row and last row of every host beat of a frame."""
    first = np.arange(FRAME_HOST_BEATS) * BEAT_W
    last = first + BEAT_W - 1
    block = first // BLOCK_INFO_BITS
    return block, (first % BLOCK_INFO_BITS) // INFO_COLUMNS, (last % BLOCK_INFO_BITS) // INFO_COLUMNS


@lru_cache(maxsize=None)
def host_beat_positions():
    """Frame-relative line positions of the first and last bit of every host beat."""
    info = np.arange(stc.FRAME_INFO_BITS).reshape(FRAME_HOST_BEATS, BEAT_W)
    position = line_position_of_staircase(staircase_of_info(info))
    return position.min(axis=1), position.max(axis=1)


@lru_cache(maxsize=None)
def word_blocks():
    """Block of a frame with which the parity and pad bits of each codeword count."""
    return np.minimum(HAM_K * np.arange(WORDS), LAST_STAIRCASE_BIT) // BLOCK_BITS


@lru_cache(maxsize=None)
def egress_beats(blocks):
    """Lock beat of the egress read of every tile row, keyed (block, tile row)."""
    lock = window_schedule.Lock(window_schedule.Schedule(), 0, 0, blocks + SCHEDULE_MARGIN,
                                1 << 40).build()
    return {key: beat for key, beat in lock.egress.items() if key[0] < blocks}


# =============================================================================
# Transmit line with planted errors
# =============================================================================
class StcLine:
    """Staircase frames of random host beats, from a transmitter that starts
    with the first frame. Planted errors invert staircase bits ahead of the
    inner encoder, so the inner code passes them on unchanged."""

    def __init__(self, frames, rng, host=None):
        self.frames = frames
        if host is None:
            host = rng.integers(0, 2, size=(frames * FRAME_HOST_BEATS, BEAT_W), dtype=np.uint8)
        self.host = host
        encoder = stc.StaircaseEncoder()
        scrambler = tx.scrambler_sequence(stc.FRAME_INFO_BITS)
        self.staircase = np.zeros((frames, stc.STAIRCASE_BITS + stc.PAD_BITS), dtype=np.uint8)
        for frame in range(frames):
            host = self.host[frame * FRAME_HOST_BEATS:(frame + 1) * FRAME_HOST_BEATS]
            info = (host.reshape(-1) ^ scrambler).reshape(BLOCKS, ROWS, INFO_COLUMNS)
            for block in range(BLOCKS):
                coded = encoder.encode_block(info[block])
                self.staircase[frame, block * BLOCK_BITS:(block + 1) * BLOCK_BITS] = coded.reshape(-1)
        self.planted = []

    def plant(self, frame, bits, label):
        self.staircase[frame, bits] ^= 1
        self.planted.append((frame, label, len(bits)))

    def line_bits(self):
        frames = []
        for frame in range(self.frames):
            data = np.zeros(stc.FRAME_DATA_BITS, dtype=np.uint8)
            data[:tx.FAW_W] = tx.FAW_BITS
            data[stc.FEC_START:] = stc.encode_inner(self.staircase[frame].reshape(WORDS, HAM_K)).reshape(-1)
            frames.append(tx.line_from_data(data) | tx.pilot_bits(FRAME_BEATS))
        return np.concatenate(frames)


def replay_line(esn0_db, seed, frames, lead):
    """The frames of a job of make ber-stc (fixed point) after `lead` frames of
    zero information, which end in a zero block like the history that the job
    starts from. Returns the line and the five-bit LLRs of the inner codewords
    of each replayed frame."""
    scrambler = tx.scrambler_sequence(stc.FRAME_INFO_BITS)
    host = [scrambler] * lead
    sent, llrs = [], []
    for info, blocks, codewords, llr in stc_dec_rx.trial_frames(esn0_db, frames, seed):
        host.append(info.reshape(-1) ^ scrambler)
        sent.append(codewords)
        llrs.append(llr)
    host = np.concatenate(host).reshape(-1, BEAT_W).astype(np.uint8)
    line = StcLine(lead + frames, None, host)
    for frame, codewords in enumerate(sent):
        words = stc.encode_inner(line.staircase[lead + frame].reshape(WORDS, HAM_K))
        if not np.array_equal(words, codewords):
            raise RuntimeError("replayed frame %d differs from the frame of the job" % frame)
    return line, llrs


def replay_llrs(llr, frame, words):
    """Line LLRs of FEC data of `frame` set to the LLRs of its inner codewords."""
    positions = line_position_of_data(stc.FEC_START + np.arange(WORDS * HAM_N))
    llr[frame * FRAME_POSITIONS + positions] = words.reshape(-1)


def miscorrecting_positions(rng, candidates, tries=2000):
    """Four component bits among `candidates` whose syndromes the t=3 locator,
    without the two parity rules, resolves into three other bits. A decoder
    without those rules would therefore miscorrect them into a word at distance 7.

    Returns (four positions, the three bits of the miscorrection)."""
    for _ in range(tries):
        pick = np.sort(rng.choice(candidates, 4, replace=False))
        word = np.zeros(stc_dec.N, dtype=np.uint8)
        word[pick] = 1
        s1, s3, s5, _, _ = stc_dec.syndromes(word[None])
        ok, sigma1, sigma2, sigma3, degree = stc_dec.locator(s1, s3, s5)
        roots = stc_dec.chien(sigma1, sigma2, sigma3)[0]
        if ok[0] and degree[0] == 3 and roots.sum() == 3 and not roots[pick].any():
            return pick, np.flatnonzero(roots)
    raise RuntimeError("no miscorrecting four-bit pattern found")


def plant_stall(line, frame, block, rng, rows=(0, ROWS - 1)):
    """A 4 x 4 pattern in block `block` of `frame`: four rows from the range `rows`
    and four information columns, so each of the four row components and of the
    four column components that cross it holds four errors. Rows and columns are
    picked so that every one of these components would be miscorrected without
    the parity rules.

    Returns (rows, columns, row miscorrection, column miscorrection)."""
    columns, row_miss = miscorrecting_positions(rng, np.arange(stc.ROWS, stc.ROWS + INFO_COLUMNS))
    columns = columns - stc.ROWS
    rows, column_miss = miscorrecting_positions(rng, np.arange(rows[0], rows[1] + 1))
    bits = (block * BLOCK_BITS + rows[:, None] * COLUMNS + columns[None, :]).reshape(-1)
    line.plant(frame, bits, "stall block %d rows %s columns %s" % (block, rows.tolist(),
                                                                    columns.tolist()))
    return rows, columns, row_miss, column_miss


# =============================================================================
# Line LLRs with impairments
# =============================================================================
def frame_slice(frame):
    return slice(frame * FRAME_POSITIONS, (frame + 1) * FRAME_POSITIONS)


@lru_cache(maxsize=None)
def data_mask():
    """Frame-relative line positions that carry FEC data: no pilot, no FAW."""
    mask = np.zeros(FRAME_POSITIONS, dtype=bool)
    mask[line_position_of_data(np.arange(stc.FEC_START, stc.FRAME_DATA_BITS))] = True
    return mask


def add_noise(llr, bits, frame, esn0_db, rng, metric):
    part = frame_slice(frame)
    llr[part] = awgn_llrs(bits[part], esn0_db, rng, metric=metric)


def add_burst(llr, bits, frame, block, length, rng):
    """Wrong-sign LLRs of random size on `length` line positions of FEC data
    around the first bit of `block`. Pilots keep their LLRs, so that the burst
    tests the code and not the loss of signal check."""
    centre = frame * FRAME_POSITIONS + int(line_position_of_staircase(block * BLOCK_BITS))
    span = np.arange(centre - length // 2, centre + length - length // 2)
    span = span[data_mask()[span % FRAME_POSITIONS]]
    size = rng.integers(1, LLR_MAX + 1, size=len(span)).astype(np.int8)
    llr[span] = np.where(bits[span] == 1, size, -size)
    return span


def add_zeros(llr, frame, beat, rate, rng):
    """Line beat `beat` of `frame` all zero, and a share `rate` of the other FEC
    data LLRs of the frame zero."""
    base = frame * FRAME_POSITIONS
    llr[base + beat * BEAT_W:base + (beat + 1) * BEAT_W] = 0
    positions = np.flatnonzero(data_mask() & (rng.random(FRAME_POSITIONS) < rate))
    llr[base + positions] = 0
    return len(positions) + BEAT_W


def add_ties(llr, bits, frame, count, rng):
    """Inner codewords whose LLRs tie: `count` words with one size for all 128
    LLRs and one or two wrong signs, and `count` words whose six least reliable
    LLRs share one size, one or two of them with the wrong sign. Every LLR of
    -15 in the frame becomes -16."""
    base = frame * FRAME_POSITIONS
    words = rng.choice(WORDS - 24, size=2 * count, replace=False)
    for number, word in enumerate(words):
        positions = base + line_position_of_data(stc.FEC_START + HAM_N * word + np.arange(HAM_N))
        sign = np.where(bits[positions] == 1, -1, 1).astype(np.int8)
        if number < count:
            size = np.full(HAM_N, rng.integers(1, 9), dtype=np.int8)
            weak = rng.choice(HAM_N, size=int(rng.integers(1, 3)), replace=False)
        else:
            size = rng.integers(6, LLR_MAX + 1, size=HAM_N).astype(np.int8)
            tied = rng.choice(HAM_N, size=6, replace=False)
            size[tied] = rng.integers(1, 5)
            weak = rng.choice(tied, size=int(rng.integers(1, 3)), replace=False)
        sign[weak] = -sign[weak]
        llr[positions] = sign * size
    part = llr[frame_slice(frame)]
    part[part == -LLR_MAX] = -16
    return len(words)


# =============================================================================
# Prediction of the host output
# =============================================================================
@dataclass
class TileRow:
    """Counts of one tile row, handed over with the egress read in frame beat `beat`."""
    beat: int
    ones: int
    zeros: int
    uncorrectable: int
    lock: int
    block: int
    row: int


def _tile_counts(final, channel, uncorrectable, extra):
    ones = int(((final == 1) & (channel >= 0)).sum()) + extra[0]
    zeros = int(((final == 0) & (channel < 0)).sum()) + extra[1]
    return ones, zeros, int(uncorrectable)


def decode_lock(words):
    """Inner and window decoding of the codewords of one lock.

    Returns a list of (block, decisions, row flags, rows failing the final
    check, whether the block is flagged whole), the blocks in order of
    leaving, the channel LLRs of the staircase bits per block, and the counts
    of the parity and pad bits per block."""
    decided, _, _ = stc_dec.chase(words, fixed=True)
    frames = -(-len(words) // WORDS)
    padded_llr = np.zeros((frames * WORDS, HAM_N), dtype=np.int64)
    padded_llr[:len(words)] = words
    padded_bits = np.zeros((frames * WORDS, HAM_N), dtype=np.uint8)
    padded_bits[:len(words)] = decided
    padded_llr = padded_llr.reshape(frames, WORDS, HAM_N)
    padded_bits = padded_bits.reshape(frames, WORDS, HAM_N)

    # blocks whose last codeword arrived
    last_word = (np.arange(1, BLOCKS + 1) * BLOCK_BITS - 1) // HAM_K
    complete = []
    for frame in range(frames):
        for block in range(BLOCKS):
            if frame * WORDS + last_word[block] < len(words):
                complete.append((frame, block))

    llr = padded_llr[..., :HAM_K].reshape(frames, -1)[:, :stc.STAIRCASE_BITS]
    bits = padded_bits[..., :HAM_K].reshape(frames, -1)[:, :stc.STAIRCASE_BITS]
    llr = llr.reshape(frames * BLOCKS, ROWS, COLUMNS)
    bits = bits.reshape(frames * BLOCKS, ROWS, COLUMNS)

    # parity and pad bits, counted with tile row 31 of their block
    extra = np.zeros((frames * BLOCKS, 2), dtype=np.int64)
    pad = np.zeros((WORDS, HAM_N), dtype=bool)
    pad[:, HAM_K:] = True
    pad[:, :HAM_K] = (np.arange(WORDS * HAM_K) > LAST_STAIRCASE_BIT).reshape(WORDS, HAM_K)
    for frame in range(frames):
        ones = ((padded_bits[frame] == 1) & (padded_llr[frame] >= 0) & pad).sum(axis=1)
        zeros = ((padded_bits[frame] == 0) & (padded_llr[frame] < 0) & pad).sum(axis=1)
        for block in range(BLOCKS):
            chosen = word_blocks() == block
            extra[frame * BLOCKS + block] = (ones[chosen].sum(), zeros[chosen].sum())

    window = stc_dec_rx.Window()
    leaving = []
    for frame, block in complete:
        index = frame * BLOCKS + block
        oldest = window.newest + 1 - stc_dec_rx.PAIRS
        previous = window.blocks.get(oldest - 1)
        out = window.push(bits[index])
        if out is None:
            continue
        number, final_block, flags = out
        final = stc_dec.is_codeword(stc_dec_rx.components(previous, final_block))
        leaving.append((number, final_block.copy(), flags.copy(), ~final, window.whole))
    return leaving, llr, extra


@dataclass
class BlockFlags:
    """Row flags of a block that leaves the window, keyed (lock, block) in
    model.block_flags, and whether it is flagged whole."""
    rows: np.ndarray
    whole: bool


@dataclass
class Expected:
    """One host beat of the model, in the fields of rx_check.Expected."""
    order: int
    lock: int
    frame: int
    position: int
    data: np.ndarray
    flag: int
    cycle: int
    optional: bool
    end: int
    end_kind: str
    lost: bool = False
    mode: str = "staircase"
    row_beat: int = -1
    egress_beat: int = -1


def predict(model, ends, locks=None):
    """Host beats of the staircase locks of `model` and the tile row counts.

    A host beat is complete at the frame beat of the egress read of the tile row
    that holds its last bit, and it carries the cycle of the line beat that
    completes that frame beat. It is optional when the framer may drop that
    frame beat at the end of the lock. Its row_beat is the frame beat of the
    lock that completes the inner codeword holding the last bit of its last
    block row, and its egress_beat that of the egress read. Sets
    model.handovers to the tile rows and model.block_flags to the row flags of
    every block that leaves."""
    locks = range(len(model.locks)) if locks is None else locks
    model.block_flags = {}
    scrambler = tx.scrambler_sequence(stc.FRAME_INFO_BITS)
    beat_block, first_row, last_row = host_beat_rows()
    expected = []
    handovers = []
    for lock in locks:
        numbers = [n for n, out in enumerate(model.beats) if out.lock == lock]
        if not numbers:
            continue
        beats = [model.beats[n] for n in numbers]
        if beats[0].frame_beat != 0 or beats[0].word != 0:
            raise RuntimeError("lock %d does not start with frame beat 0" % lock)
        words = np.concatenate([out.lanes for out in beats]).astype(np.int64)
        leaving, llr, extra = decode_lock(words)
        egress = egress_beats(len(leaving) + BLOCKS)
        last = len(beats) - 1
        completed_words = np.cumsum([len(out.lanes) for out in beats])

        def completion(key):
            beat = egress[key]
            if beat > last:
                return None
            out = beats[beat]
            return numbers[beat], out.cycle, out.optional or beat == last, beat

        for number, block, flags, failing, whole in leaving:
            model.block_flags[(lock, number)] = BlockFlags(flags, whole)
            for t in range(TILE_ROWS):
                done = completion((number, t))
                if done is None:
                    break
                rows = slice(TILE * t, TILE * t + TILE)
                counts = _tile_counts(block[rows], llr[number][rows], failing[rows].sum(),
                                      extra[number] if t == TILE_ROWS - 1 else (0, 0))
                handovers.append(TileRow(done[0], *counts, lock, number, t))
            frame, position = divmod(number, BLOCKS)
            info = block[:, :INFO_COLUMNS].reshape(-1)
            for host in range(HOST_PER_BLOCK):
                place = position * HOST_PER_BLOCK + host
                done = completion((number, last_row[place] // TILE))
                if done is None:
                    break
                start = host * BEAT_W
                data = info[start:start + BEAT_W] ^ scrambler[position * BLOCK_INFO_BITS + start:][:BEAT_W]
                flag = int(flags[first_row[place]:last_row[place] + 1].any())
                end = next(((cycle, kind) for cycle, kind in ends if cycle > done[1]), (None, None))
                row_bit = position * BLOCK_BITS + (last_row[place] + 1) * COLUMNS - 1
                row_word = frame * WORDS + row_bit // HAM_K
                row_beat = int(np.searchsorted(completed_words, row_word, side="right"))
                expected.append(Expected(0, lock, frame, place, data, flag, done[1], done[2], *end,
                                         row_beat=row_beat, egress_beat=done[3]))
    model.handovers = handovers
    return expected


def number_in_order(expected):
    expected.sort(key=lambda beat: (beat.lock, beat.frame, beat.position))
    for order, beat in enumerate(expected):
        beat.order = order
    return expected


# =============================================================================
# Counters
# =============================================================================
# A count modelled in cycle m reaches the counters between m - EARLY and
# m + LATE, the window of the braided counter check.
EARLY = rx_counters.QUIET_AFTER
LATE = rx_counters.QUIET_BEFORE


def counted_before(rows, cycle):
    """Every (ones, zeros, uncorrectable) that the counters may hold from the tile
    rows that reach them before `cycle`. The rows of one lock are counted in
    order, so a prefix of them is in."""
    options = [np.zeros(3, dtype=np.int64)]
    for lock in sorted({row[4] for row in rows}):
        own = [row for row in rows if row[4] == lock]
        least = 0
        while least < len(own) and own[least][5] and own[least][0] < cycle - LATE:
            least += 1
        most = sum(1 for row in own if row[0] < cycle + EARLY)
        sums = np.cumsum([np.zeros(3, dtype=np.int64)] +
                         [np.array(row[1:4], dtype=np.int64) for row in own], axis=0)
        choices = [sums[k] for k in range(least, max(least, most) + 1)]
        options = [a + b for a in options for b in choices]
        if len(options) > 4096:
            raise RuntimeError("too many undecided tile rows around cycle %d" % cycle)
    return {tuple(int(v) for v in option) for option in options}


def events_between(cycles, since, until):
    """Allowed counts of single events modelled in the given cycles."""
    low = sum(1 for c in cycles if since + EARLY <= c < until - LATE) if since else \
        sum(1 for c in cycles if c < until - LATE)
    high = sum(1 for c in cycles if since - LATE <= c < until + EARLY)
    return list(range(low, high + 1))


def check_snapshots(report, events, snapshots):
    """Every logged snapshot against the model, from the last clear before it."""
    since = None
    for snapshot in snapshots:
        cycle = snapshot["cycle"]
        now = counted_before(events.rows, cycle)
        before = counted_before(events.rows, since) if since is not None else {(0, 0, 0)}
        rows = sorted({tuple(a - b for a, b in zip(x, y)) for x in now for y in before})
        rows = [row for row in rows if min(row) >= 0]
        allowed = events.counts(since or 0, cycle)
        seen = snapshot["values"]
        frames = events_between(events.frames, since or 0, cycle)
        losses = events_between(events.losses, since or 0, cycle)
        print("snapshot %s in cycle %d: %s" % (snapshot["label"], cycle,
                                               " ".join(str(v) for v in seen)))
        print("  model: rows %s, failed %s, frames %s, losses %s, drops %s" % (
            rows[:4] if len(rows) > 4 else rows, rx_counters.short(allowed["failed"]),
            rx_counters.short(frames), rx_counters.short(losses),
            rx_counters.short(allowed["drops"])))
        report.check(tuple(seen[:3]) in rows, "snapshot %s: corrected ones, zeros and "
                     "uncorrectable %s, model %s" % (snapshot["label"], seen[:3], rows[:6]))
        for number, values in ((rx_counters.FAILED_BEATS, allowed["failed"]),
                               (rx_counters.RX_FRAMES, frames),
                               (rx_counters.LOCK_LOSSES, losses),
                               (rx_counters.FIFO_DROPS, allowed["drops"]),
                               (rx_counters.TX_UNDERRUNS, [0])):
            report.check(seen[number] in values, "snapshot %s: %s reads %d, model %s" % (
                snapshot["label"], rx_counters.COUNTER_NAMES[number], seen[number],
                rx_counters.short(values)))
        if snapshot["clear"]:
            since = cycle
    return len(snapshots)
