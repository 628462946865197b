# =============================================================================
# gang.py : 800G pair model, exchange, deskew and pair lock
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import rx, rx_counters, tx

# -----------------------------------------------------------------------------
# Pair constants
# -----------------------------------------------------------------------------
ROLES = ("p", "s")
GROUP_W = 32
GROUPS = tx.DATA_PER_BEAT // GROUP_W            # 31 per beat
PAD_GROUPS = tx.PAD_END // GROUP_W              # 26, FAW and pad of beat 0
COUNT_W = 16
COUNT_COPIES = (tx.PAD_END - tx.FAW_W) // COUNT_W   # 44
COUNT_MAJORITY = COUNT_COPIES // 2              # more than 22 negative reads 1
COUNT_MODULO = 1 << COUNT_W
LEAD_MAX = 32
DESKEW_BEATS = 64
LATENCY_LIMIT = 512
PAIR_VIEW = 2

# The flush of the pair is decided in the pair view, two cycles after the
# line event, and the exchange adds up to 8 cycles, so pair beats that
# complete this close to a flush may or may not reach the decoders.
FLUSH_MARGIN = rx.LOSS_MARGIN + 8

FAW_BITS = {"p": tx.FAW_BITS, "s": (1 - tx.FAW_BITS).astype(np.uint8)}


# =============================================================================
# Exchange masks
# =============================================================================
def exchanged_groups(frame_beat):
    """Data groups of a frame beat that are swapped with the partner's beat."""
    groups = (frame_beat + np.arange(GROUPS)) % 2 == 1
    if frame_beat == 0:
        groups[:PAD_GROUPS] = False
    return groups


def _frame_data_mask():
    mask = np.zeros((tx.FRAME_BEATS, tx.DATA_PER_BEAT), dtype=bool)
    for beat in range(tx.FRAME_BEATS):
        mask[beat] = np.repeat(exchanged_groups(beat), GROUP_W)
    return mask


DATA_MASK = _frame_data_mask()
LINE_MASK = np.zeros((tx.FRAME_BEATS, tx.BEAT_W), dtype=bool)
LINE_MASK[:, tx.DATA_POSITIONS] = DATA_MASK


def _frame_lane_mask():
    """The exchange in lane terms: lane coded bits n with floor(n/16) odd.

    Frame beat 0 carries lane bits 0 to 79 and every later beat 496, so the
    mask has the shape of the lane beats of the framer.
    """
    mask = np.zeros((tx.FRAME_BEATS, tx.LANES, rx.LANE_BEAT), dtype=bool)
    mask[0, :, :rx.FIRST_FEC // 2] = (np.arange(rx.FIRST_FEC // 2) // tx.B) % 2 == 1
    coded = rx.FIRST_FEC // 2 + np.arange((tx.FRAME_BEATS - 1) * rx.LANE_BEAT)
    odd = ((coded // tx.B) % 2 == 1).reshape(tx.FRAME_BEATS - 1, 1, rx.LANE_BEAT)
    mask[1:] = odd
    return mask


LANE_MASK = _frame_lane_mask()


def exchange(primary, secondary, first_frame_beat=0):
    """Swap the exchanged bits (or LLRs) of two line streams beat by beat.

    Both streams hold whole line beats of the same frame beats, the first at
    first_frame_beat. The swap is its own inverse.
    """
    beats = np.arange(len(primary)) + first_frame_beat
    mask = LINE_MASK[beats % tx.FRAME_BEATS]
    return np.where(mask, secondary, primary), np.where(mask, primary, secondary)


# =============================================================================
# Transmit
# =============================================================================
def mark_frames(line, role, first_count=0):
    """FAW of the role and the frame counter in the pad of every frame start."""
    line = line.copy()
    starts = np.arange(0, len(line), tx.FRAME_BEATS)
    counts = (first_count + np.arange(len(starts))) % COUNT_MODULO
    pad = (counts[:, None] >> np.arange(COUNT_W)) & 1
    line[starts[:, None], tx.DATA_POSITIONS[:tx.FAW_W]] = FAW_BITS[role]
    line[starts[:, None], tx.DATA_POSITIONS[tx.FAW_W:tx.PAD_END]] = np.tile(pad, COUNT_COPIES)
    return line


def pair_lines(host_primary, host_secondary, beats=None):
    """Line beats of both instances from their host halves, from a start.

    Each half is zero filled to whole frames, as tx.model_line does. Returns
    (primary line, secondary line) after the exchange and before the injector.
    """
    frames = -(-max(len(host_primary), len(host_secondary)) // tx.FRAME_HOST_BEATS)
    if beats is not None:
        frames = max(frames, -(-beats // tx.FRAME_BEATS))
    beats = frames * tx.FRAME_BEATS if beats is None else beats
    lines = []
    for role, host in zip(ROLES, (host_primary, host_secondary)):
        lines.append(mark_frames(tx.model_line(np.asarray(host, dtype=np.uint8), beats), role))
    return exchange(*lines)


def own_codes(primary, secondary, first_frame_beat=0):
    """Single-instance lines back from the pair lines: the exchange undone,
    the FAW of the primary and a zero pad in every frame start."""
    own = exchange(primary, secondary, first_frame_beat)
    result = []
    for line in own:
        line = line.copy()
        starts = np.arange((-first_frame_beat) % tx.FRAME_BEATS, len(line), tx.FRAME_BEATS)
        line[starts[:, None], tx.DATA_POSITIONS[:tx.FAW_W]] = tx.FAW_BITS
        line[starts[:, None], tx.DATA_POSITIONS[tx.FAW_W:tx.PAD_END]] = 0
        result.append(line)
    return tuple(result)


def read_count(data_llr):
    """Frame counter from the data LLRs of the first beat of a frame."""
    pad = np.asarray(data_llr)[tx.FAW_W:tx.PAD_END].reshape(COUNT_COPIES, COUNT_W)
    bits = (pad < 0).sum(axis=0) > COUNT_MAJORITY
    return int((bits.astype(np.int64) << np.arange(COUNT_W)).sum())


def component_line_share(frames=2):
    """Bits of every complete component on the partner's line, from the
    exchange mask alone. Returns (lane, row, r) counts out of 256."""
    origin = np.tile(LINE_MASK, (frames, 1)).astype(np.uint8)
    array, _ = tx.lane_arrays_from_line(origin)
    rows = array.shape[1]
    padded = np.zeros((tx.LANES, tx.SPAN + rows, tx.B, tx.N), dtype=np.int64)
    padded[:, tx.SPAN:] = array
    from yf_dec import braid
    flat = padded.reshape(tx.LANES, -1)
    share = np.zeros((tx.LANES, rows - tx.SPAN, tx.B), dtype=np.int64)
    for row in range(tx.SPAN, rows):
        share[:, row - tx.SPAN] = flat[:, braid.component_index(row)].sum(axis=-1)
    return share


# =============================================================================
# Receive, one line
# =============================================================================
class LineFramer(rx_counters.CountingFramer):
    """Framer of one line of the pair, with the FAW of its role, the frame
    counter read from every frame start, and an ordered log of its events."""

    def __init__(self, config, role):
        super().__init__(config)
        self.role = role
        self.faw_bits = FAW_BITS[role]
        self.log = []       # (cycle, kind, value) in decision order

    def _lock(self, position, cycle, beat):
        super()._lock(position, cycle, beat)
        self.log.append((cycle, "lock", self.lock_id))

    def _end_lock(self, cause, cycle, line_beat):
        super()._end_lock(cause, cycle, line_beat)
        self.log.append((cycle, "end", cause))

    def _frame_beat(self, cycle, line_beat):
        count = None
        if self.frame_beat == 0:
            count = read_count(self.stream[self.grid + tx.DATA_POSITIONS])
        number = len(self.beats)
        self.log.append((cycle, "beat", number))
        super()._frame_beat(cycle, line_beat)
        self.beats[number].count = count


# =============================================================================
# Receive, pair
# =============================================================================
@dataclass
class PairBeat:
    cycle: int
    first: int
    frame_beat: int
    lock: int
    line_beats: tuple       # indices into the beats of each line framer
    optional: bool = False


@dataclass
class LineState:
    lock: int = -1
    count: int = None       # counter of the last frame start
    frame_beat: int = -1    # frame beat of the last beat delivered
    delivered: list = field(default_factory=list)   # beat indices of the lock

    @property
    def positioned(self):
        return self.count is not None


def lead_of(primary, secondary):
    """Lead of the primary's line in beats, saturated far beyond the limit."""
    difference = (primary.count - secondary.count) % COUNT_MODULO
    if difference >= COUNT_MODULO // 2:
        difference -= COUNT_MODULO
    if difference > 1:
        return 32767
    if difference < -1:
        return -32768
    return tx.FRAME_BEATS * difference + primary.frame_beat - secondary.frame_beat


class PairModel:
    """Both framers, the lead, the pair lock and flushes, and the deskewed
    pair beats that feed both decoders.

    Every output carries the cycle of the line beat that decides it, as in
    the single-instance framer model. The pair view adds a fixed latency.
    """

    def __init__(self, config=None):
        self.config = config or rx.FramerConfig()
        self.framers = {role: LineFramer(self.config, role) for role in ROLES}
        self.beats = []
        self.locks = []
        self.events = []    # (cycle, kind, cause)
        self.leads = []     # (cycle, lead) whenever both lines have a position

    # -------------------------------------------------------------------------
    # Pair state
    # -------------------------------------------------------------------------
    def _flush(self, cycle, cause):
        if self.locked is not None:
            self.locks[self.locked].update(end=cause, end_cycle=cycle)
            for beat in reversed(self.beats):
                if beat.lock != self.locked or beat.cycle <= cycle - FLUSH_MARGIN:
                    break
                beat.optional = True
            self.events.append((cycle, "flush", cause))
        self.locked = None

    def _lock(self, cycle, lead, later):
        count = self.state[later].count
        starts = {}
        for role in ROLES:
            beats = self.framers[role].beats
            starts[role] = next((n for n in reversed(self.state[role].delivered)
                                 if beats[n].frame_beat == 0 and beats[n].count == count), None)
        if any(index is None for index in starts.values()):
            return False
        self.locked = len(self.locks)
        self.locks.append(dict(cycle=cycle, lead=lead, count=count,
                               line_locks={r: self.state[r].lock for r in ROLES},
                               line_beats={r: starts[r] for r in ROLES}))
        self.cursor = {role: self.state[role].delivered.index(starts[role]) for role in ROLES}
        self.events.append((cycle, "lock", ""))
        return True

    def _emit(self):
        while all(self.cursor[r] < len(self.state[r].delivered) for r in ROLES):
            picks = tuple(self.state[r].delivered[self.cursor[r]] for r in ROLES)
            line = [self.framers[r].beats[n] for r, n in zip(ROLES, picks)]
            frame_beat = line[0].frame_beat
            if line[1].frame_beat != frame_beat:
                raise RuntimeError("pair beat from frame beats %d and %d" % (
                    frame_beat, line[1].frame_beat))
            self.beats.append(PairBeat(max(b.cycle for b in line), int(frame_beat == 0),
                                       frame_beat, self.locked, picks))
            for role in ROLES:
                self.cursor[role] += 1

    # -------------------------------------------------------------------------
    # Whole run
    # -------------------------------------------------------------------------
    def run(self, stimuli):
        """stimuli: rx.Stimulus of each line, with the same run signal."""
        for role in ROLES:
            self.framers[role].run(stimuli[role])
        run = stimuli["p"].run
        items = []
        for order, role in enumerate(ROLES):
            for sequence, (cycle, kind, value) in enumerate(self.framers[role].log):
                items.append((cycle, order, sequence, role, kind, value))
        stops = np.flatnonzero(np.diff(np.concatenate([[0], run.astype(np.int8)])) == -1)
        for cycle in stops:
            items.append((int(cycle), -1, 0, None, "stop", None))
        items.sort(key=lambda item: item[:3])

        self.state = {role: LineState() for role in ROLES}
        self.locked = None
        self.cursor = None
        lead_over = False
        index = 0
        while index < len(items):
            cycle = items[index][0]
            losses = []
            started = {role: False for role in ROLES}
            while index < len(items) and items[index][0] == cycle:
                _, _, _, role, kind, value = items[index]
                index += 1
                if kind == "stop":
                    self._flush(cycle, "stop")
                    self.state = {r: LineState() for r in ROLES}
                    lead_over = False
                    continue
                state = self.state[role]
                if kind == "lock":
                    self.state[role] = LineState(lock=value)
                elif kind == "end":
                    losses.append((role, value))
                    self.state[role] = LineState()
                else:
                    beat = self.framers[role].beats[value]
                    if beat.lock != state.lock:
                        continue
                    state.delivered.append(value)
                    state.frame_beat = beat.frame_beat
                    if beat.frame_beat == 0:
                        state.count = beat.count
                        started[role] = True

            if losses:
                self._flush(cycle, "line")
            both = all(self.state[r].positioned for r in ROLES)
            lead = lead_of(self.state["p"], self.state["s"]) if both else None
            if lead is not None:
                self.leads.append((cycle, lead))
            beyond = lead is not None and abs(lead) > LEAD_MAX
            if beyond and not lead_over:
                self.events.append((cycle, "lead", ""))
            if lead is not None:
                lead_over = beyond

            if self.locked is not None:
                if beyond:
                    self._flush(cycle, "lead")
                else:
                    self._emit()
            if self.locked is None and lead is not None and not beyond:
                later = ("s",) if lead > 0 else ("p",) if lead < 0 else ROLES
                later = [role for role in later if started[role]]
                if later and self._lock(cycle, lead, later[0]):
                    self._emit()
        return self

    # -------------------------------------------------------------------------
    # Decoder inputs of each instance
    # -------------------------------------------------------------------------
    def instance(self, role):
        """Framer-like view of one instance: its pair beats carry its own
        code, the kept lanes of its line and the exchanged lanes of the
        partner's, and its locks are those of the pair."""
        partner = "s" if role == "p" else "p"
        order = ROLES.index(role)
        beats = []
        for beat in self.beats:
            own = self.framers[role].beats[beat.line_beats[order]].lanes
            other = self.framers[partner].beats[beat.line_beats[1 - order]].lanes
            lanes = np.where(LANE_MASK[beat.frame_beat], other, own)
            beats.append(rx.OutBeat(beat.cycle, beat.first, lanes, beat.lock, beat.frame_beat,
                                    beat.optional))
        return InstanceView(role, beats, self.locks, self.framers[role])


@dataclass
class InstanceView:
    role: str
    beats: list
    locks: list
    framer: LineFramer
    handovers: list = None


# =============================================================================
# Counts by line
# =============================================================================
def line_rows(views):
    """Row counts of each line: (cycle, ones, zeros, uncorrectable, lock, certain).

    The ones and zeros of a line are the even block columns of its own
    decoder and the odd block columns of the partner's. Uncorrectable
    components stay with the code of the instance.
    """
    result = {}
    for role in ROLES:
        partner = "s" if role == "p" else "p"
        rows = []
        for own, other in zip(views[role].handovers, views[partner].handovers):
            if (own.beat, own.row) != (other.beat, other.row):
                raise RuntimeError("the decoders of the pair hand over rows apart")
            beat = views[role].beats[own.beat]
            ones = int(own.column_ones[0::2].sum() + other.column_ones[1::2].sum())
            zeros = int(own.column_zeros[0::2].sum() + other.column_zeros[1::2].sum())
            rows.append((beat.cycle, ones, zeros, own.uncorrectable, beat.lock,
                         not beat.optional))
        result[role] = rows
    return result


# =============================================================================
# Host beats of both halves
# =============================================================================
def predict(pair, ends):
    """Views and expected host beats of both instances (rx_check.Expected)."""
    from . import rx_check
    views = {role: pair.instance(role) for role in ROLES}
    expected = {role: rx_check.predict(views[role], ends) for role in ROLES}
    return views, expected


def line_beat_cycles(pair, role, stimulus, lock):
    """Cycles of the line beats taken in the run segment of a pair lock, and
    the stream position of the first bit of the pair's first frame."""
    framer = pair.framers[role]
    start = pair.locks[lock]["line_beats"][role]
    line_lock = framer.beats[start].lock
    frame = sum(1 for beat in framer.beats[:start]
                if beat.lock == line_lock and beat.frame_beat == 0)
    position = framer.locks[line_lock]["position"] + frame * rx.FRAME_POSITIONS
    segment_of_cycle = np.cumsum(np.diff(np.concatenate([[0], stimulus.run])) == 1)
    taken = np.flatnonzero(stimulus.valid)
    taken = taken[stimulus.run[taken] == 1]
    taken = taken[segment_of_cycle[taken] == segment_of_cycle[pair.locks[lock]["cycle"]]]
    return taken, position


# =============================================================================
# Host beats counted as FIFO drops
# =============================================================================
class ArrivalLimit:
    """Last cycle in which a predicted host beat can enter the output FIFO.

    With both lines valid in every cycle and an empty FIFO, a host beat
    leaves within LATENCY_LIMIT cycles of the later line beat of its first
    bit. The part of that from the first bit to the frame beat that completes
    the beat is counted in line beats, so line gaps do not move the limit
    past the fixed egress delay.
    """

    def __init__(self, pair, stimuli):
        from . import rx_check
        self.pair = pair
        self.stimuli = stimuli
        self.first_position, _ = rx_check.host_beat_positions()
        self.completing = {(beat.lock, beat.cycle): beat for beat in pair.beats}
        self.lines = {}

    def _line(self, role, lock):
        if (role, lock) not in self.lines:
            self.lines[role, lock] = line_beat_cycles(self.pair, role, self.stimuli[role], lock)
        return self.lines[role, lock]

    def __call__(self, beat):
        completing = self.completing[beat.lock, beat.cycle]
        later, distance = -1, 0
        for order, role in enumerate(ROLES):
            cycles, base = self._line(role, beat.lock)
            first = (base + beat.frame * rx.FRAME_POSITIONS +
                     int(self.first_position[beat.position])) // rx.BEAT_W
            done = self.pair.framers[role].beats[completing.line_beats[order]].cycle
            last = int(np.searchsorted(cycles, done))
            if int(cycles[first]) > later:
                later, distance = int(cycles[first]), last - first
        return beat.cycle + LATENCY_LIMIT - distance


def stop_drop(beat, certain, arrival, resets=(), empty=()):
    """Count of a host beat left out after the last received beat of its run.

    Returns the cycles in which CNT_FIFO_DROPS of the instance can count it
    and whether it must be counted. Such a beat was dropped at a full FIFO on
    arrival, or held in the FIFO and counted after the stop that emptied it,
    or still in the egress pipeline at the stop, which discards it uncounted.
    `certain` says whether the beat completed, `arrival` gives the last cycle
    in which it can enter the FIFO, `resets` are the cycles of the instance's
    own i_rst_n and `empty` the cycles in which its FIFO is known to be empty.
    """
    end = beat.end
    if any(beat.cycle < reset and (end is None or reset <= end) for reset in resets):
        # the own reset empties the FIFO and clears the counters with it
        return (beat.cycle,), False
    limit = arrival(beat)
    if any(limit <= cycle and (end is None or cycle < end) for cycle in empty):
        # it came before the FIFO was empty, so it was dropped on arrival
        return (beat.cycle,), certain
    if end is None:
        return (beat.cycle,), False
    # the partner of a reset instance empties its FIFO PAIR_VIEW cycles after
    # the reset and logs the stop then, so arrival is sure only before that
    return (beat.cycle, end), certain and limit < end - PAIR_VIEW
