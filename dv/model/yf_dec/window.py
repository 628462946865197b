# =============================================================================
# window.py : braided decoder on the exact window schedule
# =============================================================================

import math
from dataclasses import dataclass

import numpy as np

from . import braid, channel, ebch, siso

B = braid.B
N = braid.N
COLUMNS = braid.COLUMNS
SPAN = braid.SPAN
ROW_BITS = braid.ROW_BITS
INFO_COLUMNS = braid.INFO_COLUMNS
STAGE_LAG = braid.STAGE_LAG
SOFT_STAGES = braid.SOFT_STAGES
STAGES = braid.STAGES
DEFAULT_SCALES = braid.DEFAULT_SCALES

LANES = 2
FRAME_BEATS = 1190
FRAME_ROWS = 288
FIRST_BEAT_LLRS = 80
BEAT_LLRS = 496
FRAME_LANE_BITS = FRAME_ROWS * ROW_BITS

SOFT_VISIBLE = 5
HARD_VISIBLE = 3
EGRESS_LAG = 101
EGRESS_SLOTS = 104
EGRESS_BEAT = 3
HISTORY_ROWS = SPAN

# engine calls stay small, because the engine slows down past about 100
CHUNK = 96

_bit = np.arange(ebch.N)
FRONT = _bit < N
BLOCK_COLUMN = np.where(FRONT, _bit // B, (_bit - N) // B)
ROW_DELTA = np.where(FRONT, -SPAN + 2 * BLOCK_COLUMN, 0)


# =============================================================================
# Slot timing
# =============================================================================
def completion_beat(frame_row):
    """Frame beat in which frame row 0..287 of a lane is complete."""
    return -(-(ROW_BITS * (frame_row + 1) - FIRST_BEAT_LLRS) // BEAT_LLRS)


def slot_start(slot):
    """Beat of the lock in which slot `slot` starts."""
    return FRAME_BEATS * (slot // FRAME_ROWS) + completion_beat(slot % FRAME_ROWS) + 1


def frame_beat_bits(frame_beat):
    """Lane bits (first, count) of a frame carried by one frame beat."""
    if frame_beat == 0:
        return 0, FIRST_BEAT_LLRS
    return FIRST_BEAT_LLRS + BEAT_LLRS * (frame_beat - 1), BEAT_LLRS


def history_llr(engine):
    """Channel value that makes a history position a certain zero."""
    if engine.fixed:
        return int(engine.sum_max)
    return engine.sum_max if engine.sum_max else 1e3


# =============================================================================
# Slot engine
# =============================================================================
@dataclass
class Read:
    """One block read of the trace: the writer it saw, -1 for none."""

    slot: int
    stage: int
    role: str
    column: int
    array: str
    block_row: int
    writer_stage: int
    writer_slot: int
    substituted: bool


class Core:
    """Window arrays of any number of lanes, advanced one slot at a time.

    Every read of slot s sees soft writes of slots up to s - 5 and hard writes
    of slots up to s - 3, applied in slot order. Hard writes carry a mask, so
    the merge registers of the RTL need no model of their own.
    """

    def __init__(self, engine, scales, lanes, rows, trace=False, soft_visible=SOFT_VISIBLE,
                 hard_visible=HARD_VISIBLE, stage3_front_first=3):
        self.soft_visible = soft_visible
        self.hard_visible = hard_visible
        self.stage3_front_first = stage3_front_first
        self.engine = engine
        self.scales = tuple(scales)
        self.lanes = lanes
        self.rows = rows
        positions = (SPAN + rows) * ROW_BITS
        soft_type = np.int8 if engine.fixed else np.float64
        self.llr = np.zeros((lanes, positions), dtype=soft_type)
        self.llr[:, :SPAN * ROW_BITS] = history_llr(engine)
        self.back = np.zeros((lanes, positions), dtype=soft_type)
        self.front = np.zeros((lanes, positions), dtype=soft_type)
        self.hard = np.zeros((lanes, positions), dtype=np.uint8)
        self.final = np.zeros((lanes, positions), dtype=np.uint8)
        self.fail = np.zeros((lanes, SPAN + rows), dtype=bool)
        self.last_words = np.zeros((lanes, SPAN + rows, B, ebch.N), dtype=np.uint8)
        self.last_passed = np.zeros((lanes, SPAN + rows, B), dtype=bool)
        self.pending = {}
        self.next_slot = 0

        self.trace = [] if trace else None
        self.writer = {name: np.full((SPAN + rows, COLUMNS, 2), -1, dtype=np.int64)
                       for name in ("BE", "FE", "HD", "FIN")}
        self.stats = dict(soft_decodes=0, soft_failures=0, hard_decodes=0, hard_failures=0,
                          final_decodes=0, final_failures=0)

    # -------------------------------------------------------------------------
    # Writes and their visibility
    # -------------------------------------------------------------------------
    def _post(self, visible_slot, array, index, values, mask, stage, slot):
        self.pending.setdefault(visible_slot, []).append((array, index, values, mask, stage, slot))

    def _commit(self, slot):
        for array, index, values, mask, stage, writer_slot in self.pending.pop(slot, []):
            target = {"BE": self.back, "FE": self.front, "HD": self.hard}[array]
            if mask is None:
                target[:, index] = values
            else:
                target[:, index] = np.where(mask, values, target[:, index])
            self._tag(array, index, stage, writer_slot)

    def _tag(self, array, index, stage, slot):
        rows = index // ROW_BITS
        columns = (index % N) // B
        self.writer[array][rows, columns] = (stage, slot)

    def _read(self, slot, stage, role, array, block_row, column, substituted=False):
        if self.trace is None:
            return
        if block_row < 0:
            writer = (-1, -1)
        else:
            writer = tuple(int(value) for value in self.writer[array][SPAN + block_row, column])
        self.trace.append(Read(slot, stage, role, column, array, block_row, writer[0], writer[1],
                               substituted))

    def _trace_component_reads(self, slot, stage, row, back_array, front_array, given=()):
        for column in range(COLUMNS):
            if back_array is not None:
                self._read(slot, stage, "back", back_array, row, column, column in given)
            self._read(slot, stage, "front", front_array, row - SPAN + 2 * column, column)

    # -------------------------------------------------------------------------
    # One slot
    # -------------------------------------------------------------------------
    def slot(self, slot):
        """Run every decode of `slot`; returns the egress of row slot - 101 or None."""
        if slot != self.next_slot:
            raise ValueError(f"slot {slot} out of order, expected {self.next_slot}")
        self.next_slot += 1
        self._commit(slot)
        self._soft_stages(slot)
        self._hard_stages(slot)
        row = slot - EGRESS_LAG
        if 0 <= row < self.rows:
            return self.egress(row)
        return None

    def _active(self, slot, stage):
        row = slot - STAGE_LAG * (stage - 1)
        return row if 0 <= row < self.rows else None

    def _soft_stages(self, slot):
        stages = []
        for stage in range(1, SOFT_STAGES + 1):
            row = self._active(slot, stage)
            if row is not None:
                stages.append((stage, row))
        if not stages:
            return

        # reads
        inputs = []
        priors = []
        for stage, row in stages:
            index = braid.component_index(row)
            # the RTL issues no FE read here and takes zero, which the slot rule also gives
            given = range(COLUMNS) if stage == 1 else range(3) if stage == 2 else ()
            inputs.append(self.llr[:, index])
            priors.append(np.where(FRONT, self.back[:, index], self.front[:, index]))
            self._trace_component_reads(slot, stage, row, "FE", "BE", given)

        # engines, in batches of components
        shape = (len(stages), self.lanes, B, ebch.N)
        work = np.int32 if self.engine.fixed else np.float64
        llr = np.stack(inputs).astype(work).reshape(-1, ebch.N)
        prior = np.stack(priors).astype(work).reshape(-1, ebch.N)
        scale = np.repeat([self.scales[stage - 1] for stage, _ in stages], self.lanes * B)[:, None]
        extrinsic = np.empty(llr.shape, dtype=work)
        decoded = np.empty(llr.shape[0], dtype=bool)
        for first in range(0, llr.shape[0], CHUNK):
            part = slice(first, first + CHUNK)
            extrinsic[part], _, decoded[part] = siso.decode(llr[part], prior[part], scale[part],
                                                            self.engine)
        extrinsic = extrinsic.reshape(shape)
        self.stats["soft_decodes"] += decoded.size
        self.stats["soft_failures"] += int((~decoded).sum())

        # writes, seen from slot + 5
        for position, (stage, row) in enumerate(stages):
            index = braid.component_index(row)
            back = index[:, N:].reshape(-1)
            self._post(slot + self.soft_visible, "BE", back,
                       extrinsic[position][:, :, N:].reshape(self.lanes, -1), None, stage, slot)

            # stage 3 writes no front extrinsic for block columns 0 to 2
            keep = FRONT & (ROW_DELTA + row >= 0)
            if stage == SOFT_STAGES:
                keep &= BLOCK_COLUMN >= self.stage3_front_first
            front = index[:, keep].reshape(-1)
            if front.size:
                values = extrinsic[position][:, :, keep].reshape(self.lanes, -1)
                self._post(slot + self.soft_visible, "FE", front, values, None, stage, slot)

    def _hard_stages(self, slot):
        convert_row = self._active(slot, SOFT_STAGES + 1)
        final_row = self._active(slot, STAGES)
        stages = [(stage, row) for stage, row in ((4, convert_row), (5, final_row))
                  if row is not None]
        if not stages:
            return

        # reads, stage 4 converting its own block row
        work = np.int32 if self.engine.fixed else np.float64
        words = []
        converted = None
        for stage, row in stages:
            index = braid.component_index(row)
            word = self.hard[:, index]
            if stage == 4:
                base = (SPAN + row) * ROW_BITS
                positions = base + np.arange(ROW_BITS)
                total = self.llr[:, positions].astype(work) + self.back[:, positions] + \
                    self.front[:, positions]
                converted = (total < 0).astype(np.uint8)
                word[:, :, N:] = converted[:, index[:, N:] - base]
                self._trace_component_reads(slot, stage, row, None, "HD")
                for column in range(COLUMNS):
                    self._read(slot, stage, "convert", "BE", row, column)
                    self._read(slot, stage, "convert", "FE", row, column)
            else:
                self._trace_component_reads(slot, stage, row, "HD", "HD")
            words.append(word)

        ok, corrected = ebch.decode_hard(np.stack(words))
        self.stats["hard_decodes"] += ok.size
        self.stats["hard_failures"] += int((~ok).sum())

        for position, (stage, row) in enumerate(stages):
            index = braid.component_index(row)
            word = words[position]
            result = corrected[position]
            changed = result != word
            keep = FRONT & (ROW_DELTA + row >= 0)
            front = index[:, keep].reshape(-1)
            front_values = result[:, :, keep].reshape(self.lanes, -1)

            if stage == 4:
                # new word of the own row, then masked front corrections
                base = (SPAN + row) * ROW_BITS
                new_row = converted.copy()
                new_row[:, index[:, N:] - base] = result[:, :, N:]
                self._post(slot + self.hard_visible, "HD", base + np.arange(ROW_BITS), new_row,
                           None, stage, slot)
                if front.size:
                    self._post(slot + self.hard_visible, "HD", front, front_values,
                               changed[:, :, keep].reshape(self.lanes, -1), stage, slot)
            else:
                # last decode of every component, kept for the study of unflagged rows
                self.last_words[:, SPAN + row] = result
                self.last_passed[:, SPAN + row] = ok[position]

                back = index[:, N:].reshape(-1)
                self._post(slot + self.hard_visible, "HD", back,
                           result[:, :, N:].reshape(self.lanes, -1),
                           changed[:, :, N:].reshape(self.lanes, -1), stage, slot)

                # final words go to FIN at once, because only egress reads them
                if front.size:
                    self.final[:, front] = front_values
                    self._tag("FIN", front, stage, slot)

                # fail flags of the own row and of every non-history front row
                failed = ~ok[position].all(axis=1)
                self.stats["final_decodes"] += ok[position].size
                self.stats["final_failures"] += int((~ok[position]).sum())
                flagged = [row] + [row - SPAN + 2 * column for column in range(COLUMNS)
                                   if row - SPAN + 2 * column >= 0]
                for flagged_row in flagged:
                    self.fail[:, SPAN + flagged_row] |= failed

    # -------------------------------------------------------------------------
    # Egress
    # -------------------------------------------------------------------------
    def egress(self, row):
        """Final words, counts and check of block row `row`, per lane."""
        if (self.writer["FIN"][SPAN + row, :, 0] < 0).any():
            raise RuntimeError(f"row {row} leaves before all its final words were written")
        for column in range(COLUMNS):
            self._read(row + EGRESS_LAG, 0, "egress", "FIN", row, column)

        positions = (SPAN + row) * ROW_BITS + np.arange(ROW_BITS)
        final = self.final[:, positions]
        negative = self.llr[:, positions] < 0
        column_ones = ((final == 1) & ~negative).reshape(self.lanes, B, COLUMNS, B).sum(axis=(0, 1, 3))
        column_zeros = ((final == 0) & negative).reshape(self.lanes, B, COLUMNS, B).sum(axis=(0, 1, 3))
        ones = ((final == 1) & ~negative).sum(axis=1)
        zeros = ((final == 0) & negative).sum(axis=1)

        # final check of the back components, history rows read as zero
        word, parity = ebch.syndrome(self.final[:, braid.component_index(row)])
        failing = (word != 0) | (parity != 0)

        info = final.reshape(self.lanes, B, N)[:, :, :INFO_COLUMNS].reshape(self.lanes, -1)
        flag = self.fail[:, SPAN + row] | failing.any(axis=1) | (row < HISTORY_ROWS)
        return dict(row=row, info=info, ones=ones, zeros=zeros,
                    uncorrectable=failing.sum(axis=1), fail=flag,
                    column_ones=column_ones, column_zeros=column_zeros)


# =============================================================================
# Whole streams
# =============================================================================
def decode_lanes(llr, engine, scales=DEFAULT_SCALES, **options):
    """Decode lane LLRs [lane, R, r, 128] from a lock at row 0.

    Every slot up to the last stage 5 decode runs. Returns the final bits of
    that shape and the core, whose egress_fail holds the egress fail flag of
    each lane and block row (-1 for rows that did not leave). Rows within 21
    of the end miss front decodes, so their final words are incomplete.
    """
    lanes, rows = llr.shape[:2]
    core = Core(engine, scales, lanes, rows, **options)
    core.llr[:, SPAN * ROW_BITS:] = llr.reshape(lanes, -1)
    core.egress_fail = np.full((lanes, rows), -1, dtype=np.int8)
    for slot in range(rows + STAGE_LAG * (STAGES - 1)):
        leaving = core.slot(slot)
        if leaving is not None:
            core.egress_fail[:, leaving["row"]] = leaving["fail"]
    final = core.final[:, SPAN * ROW_BITS:].reshape(llr.shape)
    return final, core


@dataclass
class HandOver:
    """One row pair leaving the window."""

    beat: int
    row: int
    first: bool
    fail: bool
    ones: int
    zeros: int
    uncorrectable: int
    info: np.ndarray  # [lane, 111*i + c]
    column_ones: np.ndarray = None   # both lanes, by block column
    column_zeros: np.ndarray = None


class Window:
    """Beat-level braided decoder of both lanes.

    Events are ("beat", first, llr[2, 496]) and ("flush",). Beats are counted
    from 0 over every beat event, and a hand-over carries the beat of its
    egress read. Beats while unlocked are ignored.
    """

    def __init__(self, engine, scales=DEFAULT_SCALES, trace=False):
        self.engine = engine
        self.scales = tuple(scales)
        self.trace = trace
        self.cores = []

    def run(self, events):
        events = list(events)
        capacities = self._capacities(events)
        handovers = []
        core = None
        scheduled = []
        lock_beat = 0
        beat = -1
        epoch = 0

        for event in events:
            if event[0] == "flush":
                core = None
                scheduled = []
                continue

            _, first, llr = event
            beat += 1
            if core is None:
                if not first:
                    continue
                core = Core(self.engine, self.scales, LANES, capacities[epoch], self.trace)
                self.cores.append(core)
                epoch += 1
                lock_beat = 0
            frame, frame_beat = divmod(lock_beat, FRAME_BEATS)
            if bool(first) != (frame_beat == 0):
                raise ValueError(f"beat {beat}: first flag {first} at frame beat {frame_beat}")

            # slot start, egress in beat 3 of slot R + 104
            if core.next_slot < core.rows and slot_start(core.next_slot) == lock_beat:
                result = core.slot(core.next_slot)
                if result is not None:
                    egress = slot_start(result["row"] + EGRESS_SLOTS) + EGRESS_BEAT
                    scheduled.append((beat + egress - lock_beat, result))
            while scheduled and scheduled[0][0] == beat:
                handovers.append(self._hand_over(*scheduled.pop(0)))

            # arrival
            start, count = frame_beat_bits(frame_beat)
            values = np.asarray(llr)[:, :count]
            if self.engine.fixed:
                values = np.maximum(values, -channel.LLR_MAX)
            offset = (SPAN * ROW_BITS) + frame * FRAME_LANE_BITS + start
            core.llr[:, offset:offset + count] = values
            lock_beat += 1

        return handovers

    @staticmethod
    def _capacities(events):
        """Rows of every lock, from its number of beats."""
        capacities = []
        beats = None
        for event in events:
            if event[0] == "flush":
                if beats is not None:
                    capacities.append(beats)
                beats = None
            elif beats is not None or event[1]:
                beats = (beats or 0) + 1
        if beats is not None:
            capacities.append(beats)
        return [max(1, math.ceil(beats * BEAT_LLRS / ROW_BITS) + 1) for beats in capacities]

    @staticmethod
    def _hand_over(beat, result):
        return HandOver(beat=beat, row=result["row"], first=result["row"] % FRAME_ROWS == 0,
                        fail=bool(result["fail"].any()), ones=int(result["ones"].sum()),
                        zeros=int(result["zeros"].sum()),
                        uncorrectable=int(result["uncorrectable"].sum()), info=result["info"],
                        column_ones=result["column_ones"], column_zeros=result["column_zeros"])


# =============================================================================
# Beats of a lane stream
# =============================================================================
def frame_beats(lane_llr):
    """Beat LLRs [beat, lane, 496] of whole frames from lane LLRs [lane, bits]."""
    lanes, bits = lane_llr.shape
    frames = bits // FRAME_LANE_BITS
    beats = np.zeros((frames * FRAME_BEATS, lanes, BEAT_LLRS), dtype=lane_llr.dtype)
    for frame in range(frames):
        data = lane_llr[:, frame * FRAME_LANE_BITS:(frame + 1) * FRAME_LANE_BITS]
        block = beats[frame * FRAME_BEATS:(frame + 1) * FRAME_BEATS]
        block[0, :, :FIRST_BEAT_LLRS] = data[:, :FIRST_BEAT_LLRS]
        rest = data[:, FIRST_BEAT_LLRS:].reshape(lanes, FRAME_BEATS - 1, BEAT_LLRS)
        block[1:] = rest.transpose(1, 0, 2)
    return beats
