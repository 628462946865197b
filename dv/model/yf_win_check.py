#!/usr/bin/env python3
# =============================================================================
# yf_win_check.py : braided window bank and schedule proof
# =============================================================================
"""Enumerate every access of the braided decoder window and prove the schedule.

The run covers start-up, several whole frames, a flush in the middle of a
frame and a relock followed by several whole frames. It exits 0 only if every
check passes. --self-test also runs deliberately broken schedules, each of
which must be caught.
"""

import argparse
import bisect
import dataclasses
import functools
import math
import multiprocessing
import sys
from collections import defaultdict

# =============================================================================
# Code and frame
# =============================================================================
B = 16
COLUMNS = 8
SPAN = 21
STAGE_LAG = 20
ROW_BITS = B * B * COLUMNS
FRAME_BEATS = 1190
FRAME_ROWS = 288
FIRST_BEAT_BITS = 80
BEAT_BITS = 496
INFO_COLUMNS = 111
PAIR_INFO_BITS = 2 * B * INFO_COLUMNS
HOST_BEATS = 999
ROUND_TRIP_LIMIT = 25

MACRO = "fakeram7_64x256"
MACRO_WORDS = 64
MACRO_AREA = 1517.411
LANES = 2
WORKERS = 2

# macros per bank and register arrays
WIDTH = {"L": 5, "BE": 5, "FE": 5, "D": 1, "G": 1}
REGISTERS = ("H",)
SOFT = ("L", "BE", "FE")

# agent: (stage, row offset from the slot, front)
AGENTS = {
    "arrival": (0, 0, False),
    "s1b": (1, 0, False), "s1f": (1, SPAN, True),
    "s2b": (2, 20, False), "s2f": (2, 20 + SPAN, True),
    "s3b": (3, 40, False), "s3f": (3, 40 + SPAN, True),
    "s4b": (4, 60, False), "s4f": (4, 60 + SPAN, True),
    "s5b": (5, 80, False), "s5f": (5, 80 + SPAN, True),
    "egress": (6, 0, False),
}

# reads: (agent, array) -> (beat, columns)
LOW = (0, 1, 2)
HIGH = (3, 4, 5, 6, 7)
LATE = (4, 5, 6, 7)
ALL = tuple(range(COLUMNS))
READS = {
    ("s1f", "L"): (0, ALL), ("s1f", "BE"): (0, ALL),
    ("s2b", "L"): (1, ALL), ("s2b", "FE"): (1, HIGH),
    ("s2f", "L"): (1, ALL), ("s2f", "BE"): (1, ALL),
    ("s3b", "L"): (2, ALL), ("s3b", "FE"): (2, LOW + LATE),
    ("s3f", "L"): (2, ALL), ("s3f", "BE"): (2, ALL),
    ("s4b", "L"): (0, LOW), ("s4b", "BE"): (0, LOW), ("s4b", "FE"): (0, LOW),
    ("s4f", "D"): (0, ALL),
    ("s5b", "D"): (1, ALL), ("s5f", "D"): (1, ALL),
}

# writes: (agent, array) -> ((slots after the decode slot, beat, columns), ...)
WRITES = {
    ("s1b", "BE"): ((5, 1, ALL),), ("s1f", "FE"): ((5, 0, HIGH), (5, 1, LOW)),
    ("s2b", "BE"): ((5, 2, ALL),), ("s2f", "FE"): ((5, 3, LOW + LATE),),
    ("s3b", "BE"): ((5, 3, ALL),), ("s3f", "G"): ((1, 0, HIGH),),
    ("s4b", "D"): ((3, 2, ALL),), ("s4b", "G"): ((1, 0, LOW),),
    ("s4f", "D"): ((3, 0, ALL),),
    ("s5b", "D"): ((3, 3, ALL),), ("s5f", "D"): ((3, 2, ALL),),
}

# channel signs are written from the input registers, not from the results
FROM_INPUT = {("s3f", "G"), ("s4b", "G")}

# Stage 3 back takes the stage 2 front extrinsic of column 3 from the stage 2
# result registers in the slot in which it lands, and it is never written.
BYPASS = {("s3b", "FE"): ("s2f", 5, (3,))}

# reads that the slot rule makes zero are not issued
ZERO_READS = {("s1b", "FE"): ALL, ("s2b", "FE"): LOW}


# =============================================================================
# Schedule
# =============================================================================
@dataclasses.dataclass(frozen=True)
class Schedule:
    reads: tuple = tuple(sorted(READS.items()))
    writes: tuple = tuple(sorted(WRITES.items()))
    arrival_beat: int = 3
    egress_slots: int = 104
    egress_beat: int = 3
    llr_rows: int = 62
    back_rows: int = 18
    front_rows: int = 38
    hard_rows: int = 42
    sign_rows: int = 57
    decision_depth: int = -4
    back_by_stage: bool = True
    batches: int = 4
    batch_offset: int = 2
    soft_latency: int = 14
    hard_latency: int = 6
    soft_visible: int = 5
    hard_visible: int = 3
    merge_s4_front: bool = True
    merge_s5_back: bool = True
    bypass: bool = True
    result_sets: tuple = (2, 2, 2, 2, 2)
    merge_registers: tuple = (1, 2)
    arrival_rows: int = 3
    decision_per_batch: bool = False
    held_decisions: tuple = (4, 5, 6, 7)

    # lookups built once per schedule
    @functools.cached_property
    def read_table(self):
        return dict(self.reads)

    @functools.cached_property
    def write_table(self):
        return dict(self.writes)

    @functools.cached_property
    def last_reads(self):
        last = {}
        for (agent, _), (beat, _) in self.reads:
            stage = AGENTS[agent][0]
            last[stage] = max(last.get(stage, beat), beat)
        return last

    def read(self, agent, array):
        return self.read_table.get((agent, array))

    def write(self, agent, array):
        return self.write_table.get((agent, array))

    def latency(self, stage):
        return self.soft_latency if stage <= 3 else self.hard_latency

    def last_read(self, stage):
        return self.last_reads[stage]

    def batch_beat(self, stage, batch):
        """Beat in which a batch is selected from the input registers into the engines."""
        return self.last_read(stage) + self.batch_offset + batch

    def capture(self, stage, batch):
        """Beat at whose end the result of a batch is captured."""
        return self.batch_beat(stage, batch) + self.latency(stage)

    def ready(self, stage):
        """Beat after the slot start from which the results of a decode can be written."""
        return self.capture(stage, self.batches - 1) + 1

    def decision_rows(self, column):
        return 2 * column + self.decision_depth

    def key(self, array, row, column, stage):
        """(bank, address) of a block; the bank is the unit of conflict."""
        if array == "L":
            return ("L", column, row % 2), (row % self.llr_rows) // 2
        if array == "BE":
            address = (stage - 1) * (self.back_rows // 2) + (row % self.back_rows) // 2
            if not self.back_by_stage:
                return ("BE", column, row % 2), address
            return ("BE", column, (row + stage) % 2), address
        if array == "FE":
            return ("FE", column), row % self.front_rows
        if array == "D":
            return ("D", column, row % 2), (row % self.hard_rows) // 2
        if array == "G":
            return ("G", column), row % self.sign_rows
        if array == "H":
            return ("H", column), row % self.decision_rows(column)
        raise ValueError(array)

    def ring(self, array, column):
        return {"L": self.llr_rows, "BE": self.back_rows, "FE": self.front_rows,
                "D": self.hard_rows, "G": self.sign_rows,
                "H": self.decision_rows(column)}[array]


# =============================================================================
# Slot timing
# =============================================================================
def completion_beat(row):
    """Frame-relative beat that completes frame row `row` (0 to 287)."""
    return math.ceil((ROW_BITS * (row + 1) - FIRST_BEAT_BITS) / BEAT_BITS)


def slot_starts(frame_start, slots):
    starts = []
    for slot in range(slots + 1):
        frame, row = divmod(slot, FRAME_ROWS)
        starts.append(frame_start + frame * FRAME_BEATS + completion_beat(row) + 1)
    return starts


def slot_lengths():
    starts = slot_starts(0, 3 * FRAME_ROWS)
    return [starts[s + 1] - starts[s] for s in range(3 * FRAME_ROWS)]


# =============================================================================
# Access generation
# =============================================================================
@dataclasses.dataclass(slots=True)
class Access:
    beat: int
    epoch: int
    array: str
    row: int
    column: int
    write: bool
    agent: str
    slot: int
    stage: int
    key: tuple = None
    merge: tuple = None
    virtual: bool = False


def agent_row(agent, slot, column):
    stage, offset, front = AGENTS[agent]
    row = slot - offset
    return row + 2 * column if front else row


def generate(schedule, epoch, frame_start, slots, cut_beat):
    """Accesses of one lock epoch, with substituted reads and conversion reads apart."""
    starts = slot_starts(frame_start, slots + 8)
    accesses = []
    substituted = []
    cancelled = 0

    def add(array, beat, row, column, write, agent, slot, merge=None, virtual=False):
        nonlocal cancelled
        access = Access(beat, epoch, array, row, column, write, agent, slot, AGENTS[agent][0],
                        merge=merge, virtual=virtual)
        if row < 0:
            if not write:
                substituted.append(access)
            return
        if beat >= cut_beat:
            cancelled += 1
            return
        region = 3 if array == "BE" and access.stage == 4 else access.stage
        access.key = schedule.key(array, row, column, region)
        accesses.append(access)

    for slot in range(slots):
        start = starts[slot]
        if start >= cut_beat:
            break
        for column in range(COLUMNS):
            add("L", start + schedule.arrival_beat, slot, column, True, "arrival", slot)

            for (agent, array), (beat, columns) in schedule.reads:
                stage = AGENTS[agent][0]
                if column not in columns or slot - STAGE_LAG * (stage - 1) < 0:
                    continue
                add(array, start + beat, agent_row(agent, slot, column), column, False, agent, slot)

            for (agent, array), columns in ZERO_READS.items():
                stage = AGENTS[agent][0]
                if column in columns and slot - STAGE_LAG * (stage - 1) >= 0:
                    substituted.append(Access(None, epoch, array, agent_row(agent, slot, column),
                                              column, False, agent, slot, stage))

            for (agent, array), spans in schedule.writes:
                stage = AGENTS[agent][0]
                if slot - STAGE_LAG * (stage - 1) < 0:
                    continue
                for lag, beat, columns in spans:
                    if column not in columns:
                        continue
                    merge = None
                    if agent == "s4f" and column == 0 and schedule.merge_s4_front:
                        merge = ("s5b", slot - 1)
                    if agent == "s5b" and column == 1 and schedule.merge_s5_back:
                        merge = ("s4f", slot - 1)
                    add(array, starts[slot + lag] + beat, agent_row(agent, slot, column), column,
                        True, agent, slot, merge)

            # the bypassed extrinsic: never written, taken from the result registers
            for (agent, array), (writer, lag, columns) in BYPASS.items():
                if column not in columns:
                    continue
                beat = dict(schedule.reads).get((agent, array), (2, ()))[0]
                if not schedule.bypass:
                    if slot - STAGE_LAG * (AGENTS[writer][0] - 1) >= 0:
                        add(array, starts[slot + lag] + 3, agent_row(writer, slot, column),
                            column, True, writer, slot)
                    if slot - STAGE_LAG * (AGENTS[agent][0] - 1) >= 0:
                        add(array, start + beat, agent_row(agent, slot, column), column, False,
                            agent, slot)
                    continue
                if slot - STAGE_LAG * (AGENTS[writer][0] - 1) >= 0:
                    add(array, starts[slot + lag] + beat, agent_row(writer, slot, column),
                        column, True, writer, slot, virtual=True)
                if slot - STAGE_LAG * (AGENTS[agent][0] - 1) >= 0:
                    add(array, start + beat, agent_row(agent, slot, column), column, False,
                        agent, slot, merge=(writer, slot - lag), virtual=True)

            # stage 3 front hands its decisions to stage 4 through registers
            if column in HIGH and slot - 40 >= 0:
                row = agent_row("s3f", slot, column)
                if schedule.decision_per_batch:
                    add("H", start + schedule.capture(3, 0), row, column, True, "s3f", slot)
                add("H", start + schedule.ready(3) - 1, row, column, True, "s3f", slot)
                # the model's front extrinsic of stage 3, seen only by the conversion
                add("FE", start + schedule.ready(3) - 1, row, column, True, "s3f", slot,
                    virtual=True)
            if column in HIGH and slot - 60 >= 0:
                row = slot - 60
                first = start + schedule.batch_beat(4, 0)
                if column in schedule.held_decisions:
                    # captured with the input registers at the end of the beat after the read
                    add("H", start + schedule.last_read(4) + 1, row, column, False, "s4b", slot)
                else:
                    add("H", first, row, column, False, "s4b", slot)
                    add("H", start + schedule.batch_beat(4, schedule.batches - 1), row, column,
                        False, "s4b", slot, virtual=True)
                for array in SOFT:
                    add(array, first, row, column, False, "s4b", slot, virtual=True)

            row = slot - schedule.egress_slots
            if row >= 0:
                for array in ("D", "G"):
                    add(array, start + schedule.egress_beat, row, column, False, "egress", slot)
    return accesses, substituted, cancelled


# =============================================================================
# Checks
# =============================================================================
class Caught(Exception):
    pass


class Result:
    def __init__(self, first_only=False):
        self.errors = defaultdict(list)
        self.counts = {}
        self.first_only = first_only

    def fail(self, check, text):
        if len(self.errors[check]) < 5:
            self.errors[check].append(text)
        self.counts[f"{check} failures"] = self.counts.get(f"{check} failures", 0) + 1
        # a deliberate fault needs only its first failure
        if self.first_only:
            raise Caught

    def count(self, name, value=1):
        self.counts[name] = self.counts.get(name, 0) + value

    @property
    def passed(self):
        return not self.errors


def real(accesses):
    return [access for access in accesses if not access.virtual]


def writer_id(access):
    return (access.epoch, access.array if access.array != "H" else "FE", access.row,
            access.column, access.agent, access.slot)


def check_conflicts(schedule, accesses, starts_of, result):
    used = {}
    for access in real(accesses):
        if access.array in REGISTERS:
            continue
        slot_key = (access.beat, access.key[0])
        if slot_key in used:
            other = used[slot_key]
            result.fail("bank", f"beat {access.beat} bank {access.key[0]}: "
                        f"{other.agent} {other.array} row {other.row} and "
                        f"{access.agent} {access.array} row {access.row}")
        else:
            used[slot_key] = access
        if access.beat - starts_of(access) >= 4:
            result.fail("bank", f"{access.agent} {access.array} in beat 4 of a slot")
    result.count("accesses", len(used))


def simulate(schedule, accesses, result):
    """Replay accesses in beat order against RAM words tagged with their writers."""
    memory = {}
    tags = {}
    written = {}
    by_beat = defaultdict(list)
    for access in accesses:
        if not access.virtual:
            by_beat[access.beat].append(access)
    own_reads = {(a.epoch, a.agent, a.slot, a.column): a for a in accesses
                 if a.array == "D" and not a.write}

    for beat in sorted(by_beat):
        group = by_beat[beat]
        for access in group:
            if not access.write:
                tags[id(access)] = memory.get(access.key)
        for access in group:
            if not access.write:
                continue
            me = writer_id(access)
            if access.array != "D":
                memory[access.key] = me
                continue
            stored = memory.get(access.key)
            expected = (me,) if access.agent == "s4b" else (stored or ()) + (me,)
            if access.agent == "s4b":
                content = (me,)
            elif access.merge is not None:
                content = written.get((access.epoch,) + access.merge + (access.column,))
                if content is None:
                    result.fail("merge", f"{access.agent} slot {access.slot} has no "
                                f"{access.merge[0]} word to merge")
                    content = ()
                content = content + (me,)
                result.count("merged writes")
            else:
                own = own_reads.get((access.epoch, access.agent, access.slot, access.column))
                content = (tags.get(id(own)) if own is not None else None) or ()
                content = content + (me,)
            if access.agent != "s4b" and (not stored or stored[0][:4] != me[:4]):
                result.fail("merge", f"{access.agent} row {access.row} column {access.column} "
                            f"writes over a word of another row")
            elif content != expected:
                result.fail("merge", f"{access.agent} slot {access.slot} row {access.row} "
                            f"column {access.column} would lose a correction")
            result.count("hard writes checked")
            memory[access.key] = expected
            written[(access.epoch, access.agent, access.slot, access.column)] = expected
    return tags


def rule_log(accesses):
    """Writes per block in decode slot order, as the slot-level model applies them."""
    log = defaultdict(list)
    for access in accesses:
        if access.write and access.array != "H":
            log[(access.epoch, access.array, access.row, access.column)].append(access)
    for writes in log.values():
        writes.sort(key=lambda access: (access.slot, access.stage))
    return log


def visible(schedule, write, reader_slot, reader):
    if write.agent == "arrival":
        return write.slot < reader_slot
    if reader == "egress":
        return True
    if write.array in SOFT:
        return write.slot <= reader_slot - schedule.soft_visible
    return write.slot <= reader_slot - schedule.hard_visible and write.agent != "s5f"


def expected_value(schedule, log, access):
    writes = log.get((access.epoch, access.array, access.row, access.column), [])
    if access.array == "D":
        return tuple(writer_id(write) for write in writes
                     if visible(schedule, write, access.slot, access.agent)) or None
    for write in reversed(writes):
        if visible(schedule, write, access.slot, access.agent):
            return writer_id(write)
    return None


def check_visibility(schedule, accesses, substituted, tags, log, result):
    for access in real(accesses):
        if access.write or access.array in REGISTERS:
            continue
        expected = expected_value(schedule, log, access)
        actual = tags.get(id(access))
        if access.array == "G":
            writes = log.get((access.epoch, "G", access.row, access.column), [])
            expected = writer_id(writes[-1]) if writes else None
        if expected is None:
            result.fail("visibility", f"{access.agent} slot {access.slot} reads {access.array} "
                        f"row {access.row} column {access.column} before any write")
        elif actual != expected:
            result.fail("visibility", f"{access.agent} slot {access.slot} reads {access.array} "
                        f"row {access.row} column {access.column}: RAM gives {actual}, "
                        f"rule gives {expected}")
        result.count("reads checked")

    # reads taken from another stage's result registers
    for access in accesses:
        if access.write or not access.virtual or access.merge is None:
            continue
        writer, slot = access.merge
        writes = log.get((access.epoch, access.array, access.row, access.column), [])
        source = [write for write in writes if write.agent == writer and write.slot == slot]
        expected = expected_value(schedule, log, access)
        if not source or writer_id(source[0]) != expected:
            result.fail("visibility", f"{access.agent} slot {access.slot} takes {access.array} "
                        f"row {access.row} column {access.column} from {writer} slot {slot}, "
                        f"rule gives {expected}")
        result.count("result register reads checked")

    for access in substituted:
        if access.row < 0:
            result.count("history reads substituted")
            continue
        if expected_value(schedule, log, access) is not None:
            result.fail("visibility", f"{access.agent} slot {access.slot} substitutes zero for "
                        f"{access.array} row {access.row} column {access.column} "
                        f"that the rule makes visible")
        result.count("zero reads substituted")

    # egress reads the final word only after every hard write of the block
    for access in real(accesses):
        if access.agent == "egress" and access.array == "D":
            writes = log.get((access.epoch, "D", access.row, access.column), [])
            if not any(write.agent == "s5f" for write in writes) or \
                    any(write.beat >= access.beat for write in writes):
                result.fail("visibility", f"egress of row {access.row} column {access.column} "
                            f"before its final write")
            result.count("egress reads checked")


def check_conversion(schedule, accesses, log, result):
    """Stage 4 takes the stage 3 front decisions of columns 3 to 7 from registers.

    They equal the model's conversion if the model's stage 4 read sees the stage 3
    front extrinsic of the same decode, and the channel and back values that stage 3
    front read are still the ones that stage 4 would read.
    """
    writes = {(a.epoch, a.row, a.column): a for a in accesses
              if a.array == "H" and a.write}
    reads = defaultdict(list)
    for access in accesses:
        if access.array == "H" and not access.write:
            reads[(access.epoch, access.row, access.column)].append(access)
    front_reads = {(a.epoch, a.row, a.column, a.array): a for a in accesses
                   if a.agent == "s3f" and not a.write and a.array in ("L", "BE")}
    for access in accesses:
        if access.agent != "s4b" or not access.virtual or access.array == "H":
            continue
        block = (access.epoch, access.row, access.column)
        expected = expected_value(schedule, log, access)
        if access.array == "FE":
            write = writes.get(block)
            if write is None or expected != writer_id(write):
                result.fail("conversion", f"stage 4 of row {access.row} column {access.column} "
                            f"would convert with {expected}, not stage 3 front")
        else:
            front = front_reads.get(block + (access.array,))
            if front is None or expected != expected_value(schedule, log, front):
                result.fail("conversion", f"{access.array} of row {access.row} column "
                            f"{access.column} changes between stage 3 front and stage 4")
        result.count("conversions checked")
    for block, pair in reads.items():
        write = writes.get(block)
        first = min(read.beat for read in pair)
        if write is None or write.beat >= first:
            result.fail("conversion", f"decision of row {block[1]} column {block[2]} "
                        f"not ready for stage 4")


def check_pairs(schedule, accesses, log, result):
    """Every close read-after-write pair of one kind has one beat outcome."""
    outcome = defaultdict(set)
    count = defaultdict(int)
    for access in real(accesses):
        if access.write or access.array in REGISTERS:
            continue
        for write in log.get((access.epoch, access.array, access.row, access.column), []):
            distance = access.slot - write.slot
            if write.virtual or write.agent == "arrival" or not 0 <= distance <= 8:
                continue
            if write.agent == access.agent and distance == 0:
                continue
            group = (access.array, write.agent, access.agent, access.column, distance)
            outcome[group].add(write.beat < access.beat)
            count[group] += 1
    table = []
    for group in sorted(outcome):
        results = outcome[group]
        if len(results) != 1:
            result.fail("pairs", f"{group} depends on the slot lengths")
            continue
        table.append((group, results.pop(), count[group]))
        result.count("pair kinds")
    return table


def check_within_stage(accesses, log, result):
    """Every front read sees its own stage's back result for that block."""
    for access in real(accesses):
        if access.write or access.agent not in ("s1f", "s2f", "s3f", "s4f", "s5f") or \
                access.array not in ("BE", "D"):
            continue
        back = access.agent[:2] + "b"
        writes = log.get((access.epoch, access.array, access.row, access.column), [])
        own = [write for write in writes if write.agent == back]
        if not own or own[0].beat >= access.beat:
            result.fail("within", f"{access.agent} slot {access.slot} misses {back} of row "
                        f"{access.row} column {access.column}")
        result.count("within-stage reads")


def check_rings(accesses, result):
    """Rows that share a word never overlap in time, within and across locks."""
    span = {}
    first = {}
    for access in sorted(accesses, key=lambda a: a.beat):
        if access.virtual and access.array != "H":
            continue
        row_key = (access.key, access.epoch, access.row)
        low, high = span.get(row_key, (access.beat, access.beat))
        span[row_key] = (min(low, access.beat), max(high, access.beat))
        if row_key not in first:
            first[row_key] = access
            if not access.write:
                result.fail("ring", f"{access.array} row {access.row} column {access.column} "
                            f"read before written")
    words = defaultdict(list)
    for (key, epoch, row), (low, high) in span.items():
        words[key].append((low, high, epoch, row))
    for key, rows in words.items():
        rows.sort()
        for earlier, later in zip(rows, rows[1:]):
            if later[0] <= earlier[1]:
                result.fail("ring", f"{key[0][0]} row {later[3]} (lock {later[2]}) enters word "
                            f"{key} at beat {later[0]} before row {earlier[3]} leaves at "
                            f"{earlier[1]}")
            result.count("ring handovers")


def check_pipeline(schedule, accesses, starts, result):
    """Writes wait for their results, and every round trip is at most 25 beats."""
    decodes = defaultdict(lambda: [None, None, None])
    for access in accesses:
        if access.agent in ("arrival", "egress") or access.array == "H" or access.virtual:
            continue
        entry = decodes[(access.epoch, access.stage, access.slot)]
        if access.write and (access.agent, access.array) in FROM_INPUT:
            continue
        if access.write:
            entry[1] = access.beat if entry[1] is None else max(entry[1], access.beat)
            entry[2] = access.beat if entry[2] is None else min(entry[2], access.beat)
        else:
            entry[0] = access.beat if entry[0] is None else min(entry[0], access.beat)
    trips = defaultdict(list)
    for (epoch, stage, slot), (first, last, early) in decodes.items():
        if last is None or first is None:
            continue
        start = starts[epoch][slot]
        if early < start + schedule.ready(stage):
            result.fail("pipeline", f"stage {stage} slot {slot} writes before its results")
        trips["soft" if stage <= 3 else "hard"].append(last - first)
    for kind, values in trips.items():
        if max(values) > ROUND_TRIP_LIMIT:
            result.fail("pipeline", f"{kind} round trip of {max(values)} beats")
        result.counts[f"{kind} round trip (beats)"] = f"{min(values)} to {max(values)}"


def check_registers(schedule, accesses, starts, result):
    """Every register is loaded before its first use and kept until its last."""
    margins = defaultdict(lambda: 1 << 30)

    def hold(kind, loaded, first_use, last_use, reloaded, where):
        """Loaded at the end of beat `loaded`, used in beats up to `last_use` and loaded
        again at the end of beat `reloaded` (None if never)."""
        if loaded >= first_use:
            result.fail("registers", f"{kind} {where} used in beat {first_use} before it is "
                        f"loaded at the end of beat {loaded}")
        if reloaded is not None:
            margins[kind] = min(margins[kind], reloaded - last_use)
            if reloaded < last_use:
                result.fail("registers", f"{kind} {where} loaded again at the end of beat "
                            f"{reloaded} before its use in beat {last_use}")
        result.count("register lifetimes checked")

    decodes = defaultdict(lambda: defaultdict(list))
    for access in accesses:
        if access.agent in ("arrival", "egress") or access.array == "H":
            continue
        if access.virtual and access.merge is None and not access.write:
            continue
        if access.virtual and access.write and access.array == "FE" and access.agent == "s3f":
            continue
        decodes[(access.epoch, access.stage)][access.slot].append(access)

    # result register reads of another stage, in the beat of their capture
    bypass = defaultdict(list)
    for access in accesses:
        if access.virtual and not access.write and access.merge is not None:
            writer, slot = access.merge
            bypass[(access.epoch, AGENTS[writer][0], slot)].append(access.beat + 1)

    for (epoch, stage), slots in decodes.items():
        bounds = starts[epoch]
        sets = schedule.result_sets[stage - 1]
        last_batch = schedule.batches - 1
        for slot, group in slots.items():
            start = bounds[slot]
            reads = [access for access in group if not access.write]
            writes = [access for access in group if access.write]

            # input registers, one per reader and array, some also written out
            later = slots.get(slot + 1)
            signs = [access.beat for access in writes
                     if (access.agent, access.array) in FROM_INPUT]
            writes = [access for access in writes
                      if (access.agent, access.array) not in FROM_INPUT]
            for access in reads:
                beat = access.beat - start
                loaded = access.beat + 1
                reloaded = None
                if later is not None and slot + 1 < len(bounds):
                    reloaded = bounds[slot + 1] + beat + 1
                last_use = start + schedule.batch_beat(stage, last_batch)
                if access.array == "L" and access.agent in ("s3f", "s4b") and signs:
                    last_use = max(last_use, max(signs))
                hold(f"stage {stage} input", loaded, start + schedule.batch_beat(stage, 0),
                     last_use, reloaded, f"{access.agent} {access.array} slot {slot}")

            # result sets used in turn
            reloaded = None
            if slots.get(slot + sets) is not None:
                reloaded = bounds[slot + sets] + schedule.capture(stage, 0)
            uses = [access.beat for access in writes]
            uses += bypass.get((epoch, stage, slot), [])
            if uses:
                hold(f"stage {stage} results", start + schedule.capture(stage, last_batch),
                     min(uses), max(uses), reloaded, f"slot {slot}")

    # merge registers, used in turn by slot
    for (epoch, stage), slots in decodes.items():
        if stage not in (4, 5):
            continue
        for slot, group in slots.items():
            for access in group:
                if not access.write or access.merge is None or access.array != "D":
                    continue
                writer, source = access.merge
                count = schedule.merge_registers[0 if access.agent == "s4f" else 1]
                captured = [a for a in decodes[(epoch, AGENTS[writer][0])].get(source, [])
                            if a.write and a.agent == writer and a.array == "D"
                            and a.column == access.column]
                after = [a for a in decodes[(epoch, AGENTS[writer][0])].get(source + count, [])
                         if a.write and a.agent == writer and a.array == "D"
                         and a.column == access.column]
                if not captured:
                    continue
                hold(f"{access.agent} merge", captured[0].beat, access.beat, access.beat,
                     after[0].beat if after else None, f"slot {slot}")

    # stage 3 front decisions of batches before the last wait for the H write
    for (epoch, stage), slots in decodes.items():
        if stage != 3:
            continue
        bounds = starts[epoch]
        for slot in slots:
            start = bounds[slot]
            reloaded = None
            if slots.get(slot + 1) is not None:
                reloaded = bounds[slot + 1] + schedule.capture(3, 0)
            hold("stage 3 decision staging", start + schedule.capture(3, schedule.batches - 2),
                 start + schedule.capture(3, schedule.batches - 1),
                 start + schedule.capture(3, schedule.batches - 1), reloaded, f"slot {slot}")

    # arrival row buffers: a row is complete at the end of the beat before its slot
    for epoch, bounds in starts.items():
        slots = sorted({a.slot for a in accesses if a.epoch == epoch and a.agent == "arrival"})
        for slot in slots:
            if slot + schedule.arrival_rows - 1 >= len(bounds):
                continue
            last = bounds[slot] + max(schedule.arrival_beat, schedule.batch_beat(1, 3))
            reloaded = bounds[slot + schedule.arrival_rows - 1] - 1
            hold("arrival row", bounds[slot] - 1, bounds[slot] + schedule.batch_beat(1, 0),
                 last, reloaded, f"row {slot}")

    for kind, margin in sorted(margins.items()):
        result.counts[f"margin, {kind} (beats)"] = margin


# =============================================================================
# Load and storage
# =============================================================================
def storage(schedule, accesses, starts, window):
    """Per array: banks, macros, words used, accesses per macro and beat."""
    low, high = window
    beats = starts[0][high] - starts[0][low]
    table = {}
    for access in real(accesses):
        if access.array in REGISTERS or access.epoch != 0:
            continue
        entry = table.setdefault(access.array, dict(banks=set(), words=defaultdict(set),
                                                    count=0))
        entry["banks"].add(access.key[0])
        entry["words"][access.key[0]].add(access.key[1])
        if starts[0][low] <= access.beat < starts[0][high]:
            entry["count"] += 1
    rows = []
    for array in ("L", "BE", "FE", "D", "G"):
        entry = table.get(array)
        if entry is None:
            continue
        banks = len(entry["banks"])
        macros = banks * WIDTH[array]
        used = sum(len(words) for words in entry["words"].values()) * WIDTH[array]
        rate = entry["count"] / (banks * beats)
        rows.append((array, banks, macros, used, macros * MACRO_WORDS, rate))
    return rows


def busiest(accesses, starts, window):
    """Most accesses of one bank in one slot, over the steady part of the first lock."""
    low, high = window
    count = defaultdict(int)
    bounds = starts[0]
    for access in real(accesses):
        if access.array in REGISTERS or access.epoch != 0:
            continue
        if not bounds[low] <= access.beat < bounds[high]:
            continue
        slot = next_slot(bounds, access.beat)
        count[(access.key[0], slot)] += 1
    return max(count.values())


def next_slot(bounds, beat):
    return max(0, bisect.bisect_right(bounds, beat) - 1)


# =============================================================================
# Latency
# =============================================================================
def line_beat(lane_bit):
    if lane_bit < FIRST_BEAT_BITS:
        return 0
    return (lane_bit - FIRST_BEAT_BITS) // BEAT_BITS + 1


def latency(schedule):
    """Beats from the first line beat of a host beat to the egress read of its last row."""
    starts = slot_starts(0, 3 * FRAME_ROWS)
    offset = schedule.egress_slots
    worst = 0
    for host in range(HOST_BEATS):
        coded = []
        for lane_info in (512 * host, 512 * host + 511):
            pair, rest = divmod(lane_info, PAIR_INFO_BITS)
            row, column = divmod(rest, INFO_COLUMNS)
            coded.append(4096 * pair + 128 * row + column)
        first_beat = line_beat(coded[0])
        last_row = coded[1] // ROW_BITS
        worst = max(worst, starts[last_row + offset] + schedule.egress_beat - first_beat)
    spans = [starts[row + offset] + schedule.egress_beat - completion_beat(row)
             for row in range(FRAME_ROWS)]
    return worst, min(spans), max(spans)


# =============================================================================
# Run
# =============================================================================
def run(schedule, frames, flush_phase, gap, first_only=False):
    result = Result(first_only)
    slots = frames * FRAME_ROWS + 300
    flush_beat = frames * FRAME_BEATS + flush_phase
    first, first_zero, cancelled = generate(schedule, 0, 0, slots, flush_beat)
    relock = flush_beat + gap
    second_slots = frames * FRAME_ROWS + 140
    second, second_zero, _ = generate(schedule, 1, relock, second_slots, 1 << 40)
    starts = {0: slot_starts(0, slots + 8), 1: slot_starts(relock, second_slots + 8)}
    result.count("in-flight accesses cancelled by flush", cancelled)
    accesses = first + second
    substituted = first_zero + second_zero
    result.count("slots", len({(a.epoch, a.slot) for a in accesses}))

    def starts_of(access):
        bounds = starts[access.epoch]
        return bounds[next_slot(bounds, access.beat)]

    try:
        check_conflicts(schedule, accesses, starts_of, result)
        tags = simulate(schedule, accesses, result)
        log = rule_log(accesses)
        check_visibility(schedule, accesses, substituted, tags, log, result)
        check_conversion(schedule, accesses, log, result)
        table = check_pairs(schedule, accesses, log, result)
        check_within_stage(accesses, log, result)
        check_rings(accesses, result)
        check_pipeline(schedule, accesses, starts, result)
        check_registers(schedule, accesses, starts, result)
    except Caught:
        return result, None, None, None
    window = (120, frames * FRAME_ROWS)
    return result, table, storage(schedule, accesses, starts, window), \
        busiest(accesses, starts, window)


def print_result(title, result, table):
    print(f"{title}: {'PASS' if result.passed else 'FAIL'}")
    for name in sorted(result.counts):
        print(f"  {name:<40} {result.counts[name]}")
    for check, texts in sorted(result.errors.items()):
        for text in texts:
            print(f"  {check}: {text}")
    if table:
        print("  close pairs (array, writer, reader, column, slots apart): seen, count")
        for group, seen, count in table:
            if group[4] <= 5:
                print(f"    {str(group):<44} {'seen' if seen else 'not seen':<9} {count}")


def print_storage(rows):
    print(f"storage per lane in {MACRO} ({MACRO_AREA} um2 each), steady state of the first lock")
    print(f"  {'array':<6} {'banks':>5} {'macros':>6} {'words used':>16} {'used':>6} "
          f"{'per macro and beat':>19}")
    total = [0, 0, 0, 0.0]
    for array, banks, macros, used, provided, rate in rows:
        print(f"  {array:<6} {banks:>5} {macros:>6} {used:>7} / {provided:<6} "
              f"{100 * used / provided:>5.1f}% {rate:>19.3f}")
        total[0] += macros
        total[1] += used
        total[2] += provided
        total[3] += rate * macros
    print(f"  {'total':<6} {'':>5} {total[0]:>6} {total[1]:>7} / {total[2]:<6} "
          f"{100 * total[1] / total[2]:>5.1f}% {total[3] / total[0]:>19.3f}")
    print(f"  both lanes: {LANES * total[0]} macros, "
          f"{LANES * total[0] * MACRO_AREA / 1e6:.3f} mm2")


def mutants():
    def moved(table, key, value):
        entries = dict(table)
        entries[key] = value
        return tuple(sorted(entries.items()))

    base = Schedule()
    return {
        "arrival write in beat 1": dict(arrival_beat=1),
        "stage 1 front extrinsic written after stage 2 reads it":
            dict(writes=moved(base.writes, ("s1f", "FE"), ((5, 1, ALL),)),
                 reads=moved(base.reads, ("s2b", "FE"), (0, HIGH))),
        "soft writes one slot early":
            dict(writes=tuple((key, tuple((4 if lag == 5 else lag, beat, columns)
                                          for lag, beat, columns in spans))
                              for key, spans in base.writes)),
        "stage 4 front write in slot s + 2":
            dict(writes=moved(base.writes, ("s4f", "D"), ((2, 3, ALL),))),
        "back extrinsics of all stages in one bank class": dict(back_by_stage=False),
        "channel ring of 60 rows": dict(llr_rows=60),
        "front extrinsic ring of 37 rows": dict(front_rows=37),
        "hard ring of 40 rows": dict(hard_rows=40),
        "sign ring of 56 rows": dict(sign_rows=56),
        "channel signs written in slot s + 2":
            dict(writes=moved(moved(base.writes, ("s3f", "G"), ((2, 0, HIGH),)),
                              ("s4b", "G"), ((2, 0, LOW),))),
        "decision registers one row short": dict(decision_depth=-5),
        "stage 4 front without merge": dict(merge_s4_front=False),
        "stage 5 back without merge": dict(merge_s5_back=False),
        "stage 5 back merge in one register": dict(merge_registers=(1, 1)),
        "stage 3 back reads the column 3 extrinsic from its bank": dict(bypass=False),
        "stage 1 with one result set": dict(result_sets=(1, 2, 2, 2, 2)),
        "batch 0 two beats after the read": dict(batch_offset=1),
        "batch 0 four beats after the read": dict(batch_offset=3),
        "stage 2 front and stage 4 back extrinsic reads swapped":
            dict(reads=moved(moved(base.reads, ("s2f", "BE"), (0, ALL)),
                             ("s4b", "BE"), (1, LOW))),
        "two arrival row buffers": dict(arrival_rows=2),
        "decisions written to H per batch": dict(decision_per_batch=True),
        "column 3 decisions captured with the input registers": dict(held_decisions=HIGH),
        "hard visibility of 4 slots": dict(hard_visible=4),
        "soft visibility of 6 slots": dict(soft_visible=6),
        "egress one slot early": dict(egress_slots=103),
    }


def run_fault(job):
    mutant, args = job
    result, _, _, _ = run(mutant, 3, args.flush_phase, args.gap, first_only=True)
    return list(result.errors)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--frames", type=int, default=4, help="whole frames per lock")
    parser.add_argument("--flush-phase", type=int, default=537, help="flush beat within a frame")
    parser.add_argument("--gap", type=int, default=3001, help="beats from flush to relock")
    parser.add_argument("--self-test", action="store_true", help="also run broken schedules")
    args = parser.parse_args()
    if args.frames < 3:
        parser.error("at least three frames per lock")

    lengths = slot_lengths()[:FRAME_ROWS]
    print(f"slot lengths per frame: {lengths.count(4)} of 4 beats, {lengths.count(5)} of 5 beats")

    schedule = Schedule()
    result, table, rows, most = run(schedule, args.frames, args.flush_phase, args.gap)
    print_result("schedule", result, table)
    print_storage(rows)
    print(f"most accesses of one bank in one slot: {most}")

    worst, row_best, row_worst = latency(schedule)
    print(f"row completion to egress read: {row_best} to {row_worst} beats")
    print(f"first line beat of a host beat to egress read of its last row: {worst} beats")
    passed = result.passed

    if args.self_test:
        faults = mutants()
        jobs = [(dataclasses.replace(schedule, **change), args) for change in faults.values()]
        with multiprocessing.Pool(WORKERS) as pool:
            outcomes = pool.map(run_fault, jobs)
        for name, errors in zip(faults, outcomes):
            kinds = ", ".join(sorted(errors)) or "nothing"
            print(f"deliberate fault '{name}': {'caught' if errors else 'MISSED'} ({kinds})")
            passed = passed and bool(errors)

    print("result:", "PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
