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
import dataclasses
import math
import sys
from collections import defaultdict

# =============================================================================
# Code and frame
# =============================================================================
B = 16
COLUMNS = 8
SPAN = 21
STAGE_LAG = 20
STAGES = 5
SOFT_STAGES = 3
ROW_BITS = B * B * COLUMNS
FRAME_BEATS = 1190
FRAME_ROWS = 288
FIRST_BEAT_BITS = 80
BEAT_BITS = 496
INFO_COLUMNS = 111
PAIR_INFO_BITS = 2 * B * INFO_COLUMNS
HOST_BEATS = 999
LATENCY_LIMIT = 512

SOFT_ARRAYS = ("LLR", "BE", "FE")
ARRAYS = SOFT_ARRAYS + ("HD", "FIN")


# =============================================================================
# Schedule
# =============================================================================
@dataclasses.dataclass(frozen=True)
class Schedule:
    classes: int = 6
    soft_rows: int = 66
    hard_rows: int = 42
    final_rows: int = 16
    read_beat: int = 0
    arrival_beat: int = 1
    batches: int = 4
    soft_latency: int = 14
    hard_latency: int = 6
    soft_visible: int = 4
    hard_visible: int = 2
    merge_s4_front: bool = True
    merge_s5_back: bool = True
    soft_write_extra: int = 0

    @property
    def soft_write(self):
        return self.read_beat + 1 + self.batches + self.soft_latency + self.soft_write_extra

    @property
    def hard_write(self):
        return self.read_beat + 1 + self.batches + self.hard_latency

    @property
    def egress_beat(self):
        return self.hard_write + 1

    def ring(self, array):
        if array in SOFT_ARRAYS:
            return self.soft_rows
        return self.hard_rows if array == "HD" else self.final_rows

    def bank(self, array, row, column):
        if array == "FIN":
            return (array, column, 0), row % self.final_rows
        return (array, column, row % self.classes), (row % self.ring(array)) // self.classes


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
@dataclasses.dataclass
class Access:
    beat: int
    epoch: int
    array: str
    row: int
    column: int
    write: bool
    agent: str
    slot: int
    key: tuple = None
    merge: tuple = None


def decode_rows(slot, stage):
    return slot - STAGE_LAG * (stage - 1)


def generate(schedule, epoch, frame_start, slots, cut_beat):
    """Accesses of one lock epoch; substituted reads are kept with beat None."""
    starts = slot_starts(frame_start, slots)
    accesses = []
    substituted = []
    cancelled = []

    def add(array, beat, row, column, write, agent, slot, merge=None):
        access = Access(beat, epoch, array, row, column, write, agent, slot, merge=merge)
        if row < 0:
            if not write:
                substituted.append(access)
            return
        if beat >= cut_beat:
            cancelled.append(access)
            return
        accesses.append(access)

    def substitute(array, row, column, agent, slot):
        substituted.append(Access(None, epoch, array, row, column, False, agent, slot))

    read = schedule.read_beat
    soft_write = schedule.soft_write
    hard_write = schedule.hard_write
    for slot in range(slots):
        start = starts[slot]
        if start >= cut_beat:
            break
        for column in range(COLUMNS):
            add("LLR", start + schedule.arrival_beat, slot, column, True, "arrival", slot)

            for stage in (1, 2, 3):
                row = decode_rows(slot, stage)
                if row < 0:
                    continue
                front = row - SPAN + 2 * column
                back_agent = f"s{stage}b"
                front_agent = f"s{stage}f"
                if stage > 1:
                    add("LLR", start + read, row, column, False, back_agent, slot)
                if stage == 1 or (stage == 2 and column < 3):
                    substitute("FE", row, column, back_agent, slot)
                else:
                    add("FE", start + read, row, column, False, back_agent, slot)
                add("LLR", start + read, front, column, False, front_agent, slot)
                add("BE", start + read, front, column, False, front_agent, slot)
                add("BE", start + soft_write, row, column, True, back_agent, slot)
                if stage < 3 or column >= 3:
                    add("FE", start + soft_write, front, column, True, front_agent, slot)

            row = decode_rows(slot, 4)
            if row >= 0:
                front = row - SPAN + 2 * column
                for array in SOFT_ARRAYS:
                    add(array, start + read, row, column, False, "s4b", slot)
                add("HD", start + read, front, column, False, "s4f", slot)
                add("HD", start + hard_write, row, column, True, "s4b", slot)
                merge = None
                if column == 0 and schedule.merge_s4_front:
                    merge = ("s5b", slot - 1)
                add("HD", start + hard_write, front, column, True, "s4f", slot, merge)

            row = decode_rows(slot, 5)
            if row >= 0:
                front = row - SPAN + 2 * column
                add("HD", start + read, row, column, False, "s5b", slot)
                add("HD", start + read, front, column, False, "s5f", slot)
                merge = None
                if column == 1 and schedule.merge_s5_back:
                    merge = ("s4f", slot - 1)
                add("HD", start + hard_write, row, column, True, "s5b", slot, merge)
                add("FIN", start + hard_write, front, column, True, "s5f", slot)

            row = slot - (STAGE_LAG * (STAGES - 1) + SPAN)
            if row >= 0:
                add("FIN", start + schedule.egress_beat, row, column, False, "egress", slot)

    for access in accesses:
        access.key = schedule.bank(access.array, access.row, access.column)
    return accesses, substituted, len(cancelled)


# =============================================================================
# Checks
# =============================================================================
class Result:
    def __init__(self):
        self.errors = defaultdict(list)
        self.counts = defaultdict(int)

    def fail(self, check, text):
        if len(self.errors[check]) < 5:
            self.errors[check].append(text)
        self.counts[f"{check} failures"] += 1

    @property
    def passed(self):
        return not self.errors


def visible_slot(schedule, array, reader):
    """Latest writer slot that a read in slot `reader` may see by the slot rule."""
    if array == "LLR":
        return reader - 1
    if array in ("BE", "FE"):
        return reader - schedule.soft_visible
    if array == "HD":
        return reader - schedule.hard_visible
    return reader


def writer_id(access):
    return (access.epoch, access.array, access.row, access.column, access.agent, access.slot)


def check_conflicts(accesses, result):
    used = {}
    for access in accesses:
        slot_key = (access.beat, access.key[0])
        if slot_key in used:
            other = used[slot_key]
            result.fail("bank", f"beat {access.beat} bank {access.key[0]}: "
                        f"{other.agent} {other.array} row {other.row} and "
                        f"{access.agent} {access.array} row {access.row}")
        else:
            used[slot_key] = access
    result.counts["accesses"] += len(accesses)
    result.counts["banks used"] = len({access.key[0] for access in accesses})


def simulate(schedule, accesses, result):
    """Replay accesses in beat order against tagged RAM words."""
    memory = {}
    read_tags = {}
    written = {}
    by_beat = defaultdict(list)
    for access in accesses:
        by_beat[access.beat].append(access)

    for beat in sorted(by_beat):
        group = by_beat[beat]
        for access in group:
            if not access.write:
                read_tags[id(access)] = memory.get(access.key)
        for access in group:
            if not access.write:
                continue
            me = writer_id(access)
            stored = memory.get(access.key)
            if access.array == "HD":
                content = hd_write_content(schedule, access, read_tags, written, accesses, result)
                expected = (me,) if access.agent == "s4b" else (stored or ()) + (me,)
                if access.agent != "s4b" and (not stored or stored[0][:4] != me[:4]):
                    result.fail("merge", f"{access.agent} row {access.row} column "
                                f"{access.column} writes over a word of another row")
                elif content != expected:
                    result.fail("merge", f"{access.agent} slot {access.slot} row {access.row} "
                                f"column {access.column} would lose a correction")
                result.counts["hard writes checked"] += 1
                memory[access.key] = expected
                written[(access.agent, access.slot, access.column)] = expected
            else:
                memory[access.key] = me
    return read_tags


def hd_write_content(schedule, access, read_tags, written, accesses, result):
    me = writer_id(access)
    if access.agent == "s4b":
        return (me,)
    if access.merge is not None:
        agent, slot = access.merge
        source = written.get((agent, slot, access.column))
        if source is None:
            result.fail("merge", f"{access.agent} slot {access.slot} has no {agent} word to merge")
            return ()
        result.counts["merged writes"] += 1
        return source + (me,)
    own = own_read(access, accesses)
    base = read_tags.get(id(own)) if own is not None else None
    return (base or ()) + (me,)


_own_reads = {}


def own_read(access, accesses):
    if not _own_reads:
        for candidate in accesses:
            if candidate.array == "HD" and not candidate.write:
                _own_reads[(candidate.epoch, candidate.agent, candidate.slot, candidate.column)] = candidate
    return _own_reads.get((access.epoch, access.agent, access.slot, access.column))


def expected_tags(schedule, accesses):
    """Per block, the writes in slot order, for the slot-level rule."""
    log = defaultdict(list)
    for access in accesses:
        if access.write:
            log[(access.epoch, access.array, access.row, access.column)].append(access)
    for writes in log.values():
        writes.sort(key=lambda access: (access.slot, access.beat))
    return log


def check_visibility(schedule, accesses, substituted, read_tags, result):
    log = expected_tags(schedule, accesses)
    for access in accesses:
        if access.write:
            continue
        writes = log.get((access.epoch, access.array, access.row, access.column), [])
        limit = visible_slot(schedule, access.array, access.slot)
        seen = [write for write in writes if write.slot <= limit]
        actual = read_tags.get(id(access))
        if access.array == "HD":
            expected = tuple(writer_id(write) for write in seen) or None
        else:
            expected = writer_id(seen[-1]) if seen else None
        if expected is None:
            result.fail("visibility", f"{access.agent} slot {access.slot} reads {access.array} "
                        f"row {access.row} column {access.column} before any write")
        elif actual != expected:
            result.fail("visibility", f"{access.agent} slot {access.slot} reads {access.array} "
                        f"row {access.row} column {access.column}: RAM gives {actual}, "
                        f"rule gives {expected}")
        result.counts["reads checked"] += 1

    for access in substituted:
        if access.row < 0:
            result.counts["history reads substituted"] += 1
            continue
        writes = log.get((access.epoch, access.array, access.row, access.column), [])
        limit = visible_slot(schedule, access.array, access.slot)
        if any(write.slot <= limit for write in writes):
            result.fail("visibility", f"{access.agent} slot {access.slot} substitutes zero for "
                        f"{access.array} row {access.row} column {access.column} "
                        f"that the rule makes visible")
        result.counts["zero reads substituted"] += 1

    # the final word leaves only after the last hard write
    for access in accesses:
        if access.array == "HD" and not access.write and access.agent == "s5f":
            writes = log.get((access.epoch, "HD", access.row, access.column), [])
            if any(write.beat >= access.beat for write in writes):
                result.fail("visibility", f"HD row {access.row} column {access.column} "
                            f"written after its final read")
            result.counts["final reads checked"] += 1


def check_pairs(schedule, accesses, result):
    """Beat outcome of every close read-after-write pair, grouped by kind."""
    log = expected_tags(schedule, accesses)
    outcome = defaultdict(set)
    count = defaultdict(int)
    for access in accesses:
        if access.write:
            continue
        for write in log.get((access.epoch, access.array, access.row, access.column), []):
            distance = access.slot - write.slot
            if write.agent == "arrival" or distance > 8 or distance < 0:
                continue
            if write.agent == access.agent and distance == 0:
                continue
            group = (access.array, write.agent, access.agent, access.column, distance)
            outcome[group].add(write.beat < access.beat)
            count[group] += 1
    table = []
    for group in sorted(outcome, key=lambda g: (g[0], g[1], g[2], g[3], g[4])):
        results = outcome[group]
        if len(results) != 1:
            result.fail("pairs", f"{group} depends on the slot lengths")
            continue
        seen = results.pop()
        rule = group[4] >= (schedule.soft_visible if group[0] in ("BE", "FE")
                            else schedule.hard_visible if group[0] == "HD" else 0)
        if seen != rule:
            result.fail("pairs", f"{group} seen={seen}, rule says {rule}")
        table.append((group, seen, count[group]))
        result.counts["pair kinds"] += 1
    return table


def check_within_stage(schedule, accesses, result):
    """Every front read sees its own stage's back result for that block."""
    log = expected_tags(schedule, accesses)
    for access in accesses:
        if access.write or not access.agent.endswith("f") or access.array not in ("BE", "HD"):
            continue
        stage = access.agent[1]
        back = f"s{stage}b"
        writes = log.get((access.epoch, access.array, access.row, access.column), [])
        own = [write for write in writes if write.agent == back]
        if not own or own[0].beat >= access.beat:
            result.fail("within", f"{access.agent} slot {access.slot} misses {back} of row "
                        f"{access.row} column {access.column}")
        result.counts["within-stage reads"] += 1


def check_rings(schedule, accesses, result):
    """Rows sharing a ring entry never overlap in time, within and across epochs."""
    span = {}
    for access in accesses:
        key = (access.array, access.epoch, access.row)
        low, high = span.get(key, (access.beat, access.beat))
        span[key] = (min(low, access.beat), max(high, access.beat))
    first_write = {}
    for access in sorted(accesses, key=lambda a: a.beat):
        key = (access.array, access.epoch, access.row)
        if key not in first_write:
            first_write[key] = access
            if not access.write:
                result.fail("ring", f"{access.array} row {access.row} read before written")
    entries = defaultdict(list)
    for (array, epoch, row), (low, high) in span.items():
        entries[(array, row % schedule.ring(array))].append((low, high, epoch, row))
    for (array, _), rows in entries.items():
        rows.sort()
        for earlier, later in zip(rows, rows[1:]):
            if later[0] <= earlier[1]:
                result.fail("ring", f"{array} row {later[3]} (epoch {later[2]}) enters at "
                            f"beat {later[0]} before row {earlier[3]} (epoch {earlier[2]}) "
                            f"leaves at {earlier[1]}")
            result.counts["ring handovers"] += 1
    for array in ARRAYS:
        live = max((high - low for (a, _, _), (low, high) in span.items() if a == array), default=0)
        result.counts[f"{array} longest row life (beats)"] = live


def check_pipeline(schedule, result):
    soft_round_trip = schedule.soft_write - schedule.read_beat
    hard_round_trip = schedule.hard_write - schedule.read_beat
    if soft_round_trip > 25 or hard_round_trip > 25:
        result.fail("pipeline", "round trip over 25 beats")
    if schedule.egress_beat <= schedule.hard_write:
        result.fail("pipeline", "egress reads before the last stage 5 write")
    result.counts["soft round trip"] = soft_round_trip
    result.counts["hard round trip"] = hard_round_trip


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
    offset = STAGE_LAG * (STAGES - 1) + SPAN
    worst = 0
    for host in range(HOST_BEATS):
        lane_first = 512 * host
        lane_last = 512 * host + 511
        coded = []
        for lane_info in (lane_first, lane_last):
            pair, rest = divmod(lane_info, PAIR_INFO_BITS)
            row, column = divmod(rest, INFO_COLUMNS)
            coded.append(4096 * pair + 128 * row + column)
        first_beat = line_beat(coded[0])
        last_row = coded[1] // ROW_BITS
        egress = starts[last_row + offset] + schedule.egress_beat
        worst = max(worst, egress - first_beat)
    row_worst = max(starts[row + offset] + schedule.egress_beat - completion_beat(row)
                    for row in range(FRAME_ROWS))
    row_best = min(starts[row + offset] + schedule.egress_beat - completion_beat(row)
                   for row in range(FRAME_ROWS))
    return worst, row_best, row_worst


# =============================================================================
# Run
# =============================================================================
def run(schedule, frames, flush_phase, gap, verbose):
    _own_reads.clear()
    result = Result()
    slots = frames * FRAME_ROWS + 300
    flush_beat = frames * FRAME_BEATS + flush_phase
    first, first_sub, cancelled = generate(schedule, 0, 0, slots, flush_beat)
    relock = flush_beat + gap
    second, second_sub, _ = generate(schedule, 1, relock, frames * FRAME_ROWS + 140, 1 << 40)
    result.counts["in-flight accesses cancelled by flush"] = cancelled
    accesses = first + second
    substituted = first_sub + second_sub
    result.counts["slots"] = len({(a.epoch, a.slot) for a in accesses})
    result.counts["frames per lock"] = frames

    check_pipeline(schedule, result)
    check_conflicts(accesses, result)
    read_tags = simulate(schedule, accesses, result)
    check_visibility(schedule, accesses, substituted, read_tags, result)
    table = check_pairs(schedule, accesses, result)
    check_within_stage(schedule, accesses, result)
    check_rings(schedule, accesses, result)
    return result, table


def print_result(title, result, table, verbose):
    print(f"{title}: {'PASS' if result.passed else 'FAIL'}")
    for name in sorted(result.counts):
        print(f"  {name:<36} {result.counts[name]}")
    for check, texts in sorted(result.errors.items()):
        for text in texts:
            print(f"  {check}: {text}")
    if verbose and table:
        print("  close pairs (array, writer, reader, column, slots apart): seen, count")
        for group, seen, count in table:
            if group[4] <= 6:
                print(f"    {str(group):<44} {'seen' if seen else 'not seen':<9} {count}")


MUTANTS = {
    "two row classes": dict(classes=2, soft_rows=66, hard_rows=42),
    "soft write one beat late": dict(soft_write_extra=1),
    "arrival in the read beat": dict(arrival_beat=0),
    "hard ring of 36 rows": dict(hard_rows=36),
    "soft ring of 60 rows": dict(soft_rows=60),
    "stage 4 front without merge": dict(merge_s4_front=False),
    "stage 5 back without merge": dict(merge_s5_back=False),
    "hard visibility of 4 slots": dict(hard_visible=4),
    "soft visibility of 6 slots": dict(soft_visible=6),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--frames", type=int, default=4, help="whole frames per lock")
    parser.add_argument("--flush-phase", type=int, default=537, help="flush beat within a frame")
    parser.add_argument("--gap", type=int, default=3001, help="beats from flush to relock")
    parser.add_argument("--self-test", action="store_true", help="also run broken schedules")
    parser.add_argument("-v", "--verbose", action="store_true")
    args = parser.parse_args()
    if args.frames < 3:
        parser.error("at least three frames per lock")

    lengths = slot_lengths()[:FRAME_ROWS]
    print(f"slot lengths per frame: {lengths.count(4)} of 4 beats, {lengths.count(5)} of 5 beats")
    print(f"5-beat slots at frame rows {[r for r, n in enumerate(lengths) if n == 5]}")

    schedule = Schedule()
    result, table = run(schedule, args.frames, args.flush_phase, args.gap, args.verbose)
    print_result("schedule", result, table, True)

    worst, row_best, row_worst = latency(schedule)
    print(f"row completion to egress read: {row_best} to {row_worst} beats")
    print(f"first line beat of a host beat to egress read of its last row: {worst} beats")
    passed = result.passed

    if args.self_test:
        for name, change in MUTANTS.items():
            mutant = dataclasses.replace(schedule, **change)
            mutant_result, _ = run(mutant, 3, args.flush_phase, args.gap, False)
            caught = not mutant_result.passed
            kinds = ", ".join(sorted(mutant_result.errors)) or "nothing"
            print(f"deliberate fault '{name}': {'caught' if caught else 'MISSED'} ({kinds})")
            passed = passed and caught

    print("result:", "PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
