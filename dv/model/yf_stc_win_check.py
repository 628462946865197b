#!/usr/bin/env python3
# =============================================================================
# yf_stc_win_check.py : staircase window bank and schedule proof
# =============================================================================
"""Enumerate every access of the staircase decoder window and prove the schedule.

The run covers start-up, whole frames and two flushes in the middle of a block,
each followed by a relock. It exits 0 only if every check passes. --self-test also runs
deliberately broken schedules, each of which must be caught.
"""

import argparse
import bisect
import dataclasses
import multiprocessing
import operator
import sys
import time
from collections import defaultdict

# =============================================================================
# Code and frame
# =============================================================================
ROWS = 512
COLUMNS = 510
INFO_COLUMNS = 478
TILE = 16
TILE_ROWS = ROWS // TILE
TILE_COLUMNS = -(-COLUMNS // TILE)
ZERO_ROWS = 2
BLOCK_BITS = ROWS * COLUMNS
BLOCK_INFO_BITS = ROWS * INFO_COLUMNS
TILE_ROW_BITS = TILE * COLUMNS
FRAME_BEATS = 2268
BLOCKS_PER_FRAME = 8
DATA_PER_BEAT = 992
FEC_START = 128
HAM_N = 128
HAM_K = 119
HOST_BITS = 1024
HOST_PER_BLOCK = BLOCK_INFO_BITS // HOST_BITS
PAIRS = 5
LATENCY_LIMIT = 2304
FRONT_CYCLES = 6               # input register, realignment, pilot removal
BACK_CYCLES = 20               # final check, host beat assembly, FIFO
WORKERS = 2

# one macro shape per array: name, words, bits, Liberty area in um2
SHAPES = {"D": ("fakeram7_64x256", 64, 256, 1517.411),
          "G": ("fakeram7_256x256", 256, 256, 2751.883)}

assert TILE_ROWS == 32 and TILE_COLUMNS == 32
assert BLOCK_INFO_BITS % HOST_BITS == 0


# =============================================================================
# Schedule
# =============================================================================
@dataclasses.dataclass(frozen=True)
class Schedule:
    group: int = 8                 # issues between breaks
    gap: int = 2                   # beats of each break
    window: int = 49               # beats per pair decode
    read_to_input: int = 2         # read beat to decoder input beat
    word_latency: int = 6          # yf_bch_hd_stc LATENCY
    row_write: int = 9             # beats from the issue read to its row write
    column_write: int = 10         # beats from the issue read to the column write it completes
    carry_load: int = 2            # beat after the read that loads the carry columns
    hold_columns: bool = True      # columns of the previous issue kept for the column write
    hard_buffers: int = 8          # buffer positions of D, seven hold blocks
    sign_buffers: int = 7
    arrival_lag: int = 8           # line beat of the last codeword to tile row complete
    arrival_rows: int = 2          # tile row buffers of each arrival field
    arrival_waits: bool = True     # arrival writes only into free banks
    egress_start: int = 50         # period beat of the first egress read of a block
    egress_pitch: int = 8          # nominal beats between egress reads
    egress_rows: int = 3           # tile row buffers of the egress
    egress_period: int = 5         # periods from block arrival to its egress
    period_lead: int = 0           # beats by which a period starts ahead of its block
    sign_handover: str = "row"     # G buffer handed to the arriving block by tile row or block
    flush_egress: str = "complete" # host beats kept by a flush: complete, sent or started

    def span(self):
        """Beats from the first read to one past the last write of a decode."""
        return max(self.column_tile_write(u) for u in range(TILE_COLUMNS)) + 1

    def issue(self, q):
        """Beat of issue q within the pair window."""
        return q + self.gap * (q // self.group)

    def result(self, q):
        """Beat at whose end the results of issue q are captured."""
        return self.issue(q) + self.read_to_input + self.word_latency

    def column_tile_write(self, u):
        """Window beat of the column write of tile column u."""
        if u == TILE_COLUMNS - 1:
            return self.issue(u) + self.column_write + 1
        return self.issue(u + 1) + self.column_write

    def column_sources(self, u):
        """Issues whose results the column write of tile column u holds."""
        if u == TILE_COLUMNS - 1:
            return (u,)
        return (u, u + 1) if self.hold_columns else (u + 1,)


def component_issue(column):
    """Issue of the component that holds column `column` of the older block."""
    return (column + ZERO_ROWS) // TILE


# =============================================================================
# Banking
# =============================================================================
def hard_bank(block, t, u, schedule):
    """(bank, address) of D tile (t, u) of block `block`."""
    buffer = block % schedule.hard_buffers
    diagonal = (t + u) % TILE_ROWS
    bank = (diagonal * 2 + block % 2) * 2 + t % 2
    return bank, (buffer // 2) * (TILE_ROWS // 2) + t // 2


def sign_bank(block, t, u, schedule):
    """(bank, address) of G tile (t, u); G is banked by tile column."""
    buffer = block % schedule.sign_buffers
    return u, buffer * TILE_ROWS + t


# =============================================================================
# Timing of arrival
# =============================================================================
def codeword_beat(word):
    """Frame beat in which inner codeword `word` is complete."""
    return (FEC_START + HAM_N * word + HAM_N - 1) // DATA_PER_BEAT


def line_beat(staircase_bit):
    word, bit = divmod(staircase_bit, HAM_K)
    return (FEC_START + HAM_N * word + bit) // DATA_PER_BEAT


def tile_row_ready(block, t, schedule):
    """Lock beat from which tile row t of block `block` can be written to G."""
    frame, position = divmod(block, BLOCKS_PER_FRAME)
    last = position * BLOCK_BITS + TILE_ROW_BITS * (t + 1) - 1
    return frame * FRAME_BEATS + codeword_beat(last // HAM_K) + schedule.arrival_lag


def period_start(block, schedule):
    return tile_row_ready(block, TILE_ROWS - 1, schedule) + 1 - schedule.period_lead


# =============================================================================
# Access generation
# =============================================================================
# access: (beat, array, bank, address, write, lock, block, tile, owner), where
# tile is (t, u) and owner names the agent, its decode and its issue
class Lock:
    def __init__(self, schedule, lock, base, blocks, cut, phase=None):
        self.schedule = schedule
        self.lock = lock
        self.base = base
        self.blocks = blocks
        self.cut = cut
        self.phase = phase
        self.accesses = []
        self.substituted = 0
        self.cancelled = 0
        self.decodes = []
        self.egress = {}
        self.arrival = {}
        self.signs = {}
        self.registers = []

    def add(self, beat, array, block, t, u, write, owner, reserve=False):
        if array == "D":
            bank, address = hard_bank(block, t, u, self.schedule)
            self.reserved[beat].add(bank)
        else:
            bank, address = sign_bank(block, t, u, self.schedule)
        if reserve:
            return
        beat += self.base
        if beat >= self.cut:
            self.cancelled += 1
            return
        self.accesses.append((beat, array, bank, address, write, self.lock, block, (t, u), owner))

    def stream(self, beat, array, block, tiles, write, owner, reserve):
        """One access of each tile of a tile row or tile column in one beat."""
        if array == "G":
            for t, u in tiles:
                self.add(beat, array, block, t, u, write, owner, reserve)
            return
        schedule = self.schedule
        banks = [hard_bank(block, t, u, schedule) for t, u in tiles]
        self.reserved[beat].update(bank for bank, _ in banks)
        if reserve:
            return
        beat += self.base
        if beat >= self.cut:
            self.cancelled += len(tiles)
            return
        lock = self.lock
        self.accesses.extend((beat, "D", bank, address, write, lock, block, tile, owner)
                             for (bank, address), tile in zip(banks, tiles))

    def tile_row_banks(self, block, t):
        return {hard_bank(block, t, u, self.schedule)[0] for u in range(TILE_COLUMNS)}

    def tile_row(self, beat, array, block, t, write, owner):
        """One tile row of D or G in one beat, for arrival and egress."""
        tiles = [(t, u) for u in range(TILE_COLUMNS)]
        self.stream(beat, array, block, tiles, write, owner, False)

    def arrival_ready(self, key):
        return tile_row_ready(key[0], key[1], self.schedule)

    def start(self, period):
        return period_start(period, self.schedule)

    def build(self):
        s = self.schedule
        periods = self.blocks + s.egress_period + 2
        starts = [self.start(n) for n in range(periods + 1)]
        self.starts = starts

        # pair decodes; idle ones still reserve their D banks
        self.reserved = defaultdict(set)
        for n in range(periods):
            for k in range(PAIRS):
                pair = n - (PAIRS - 1) + k
                idle = pair < 0 or pair >= self.blocks
                self.decode(n, k, pair, starts[n] + k * s.window, reserve=idle)

        # arrival writes D in row order in beats free of decodes
        for block in range(self.blocks):
            for t in range(TILE_ROWS):
                beat = tile_row_ready(block, t, s)
                if self.arrival:
                    beat = max(beat, max(self.arrival.values()) + 1)
                banks = self.tile_row_banks(block, t)
                while s.arrival_waits and self.reserved[beat] & banks:
                    beat += 1
                self.arrival[(block, t)] = beat
                self.tile_row(beat, "D", block, t, True, ("arrival", block, t))

        # egress reads D and G in the first beat at or after the nominal beat
        # in which its D banks are free
        sign_busy = set()
        previous = None
        for block in range(self.blocks - 1):
            leave = starts[block + s.egress_period]
            for t in range(TILE_ROWS):
                beat = leave + s.egress_start + s.egress_pitch * t
                if previous is not None:
                    beat = max(beat, previous + 1)
                banks = self.tile_row_banks(block, t)
                while self.reserved[beat] & banks:
                    beat += 1
                previous = beat
                sign_busy.add(beat)
                self.egress[(block, t)] = beat
                self.tile_row(beat, "D", block, t, False, ("egress", block, t))
                self.tile_row(beat, "G", block, t, False, ("egress", block, t))

        # arrival writes G in row order in beats without an egress read
        previous = None
        for block in range(self.blocks):
            for t in range(TILE_ROWS):
                beat = tile_row_ready(block, t, s)
                if previous is not None:
                    beat = max(beat, previous + 1)
                older = (block - s.sign_buffers, TILE_ROWS - 1)
                if s.sign_handover == "block" and older in self.egress:
                    beat = max(beat, self.egress[older] + 1)
                while s.arrival_waits and beat in sign_busy:
                    beat += 1
                previous = beat
                self.signs[(block, t)] = beat
                self.tile_row(beat, "G", block, t, True, ("arrival", block, t))

        return self

    def decode(self, period, slot, pair, start, reserve=False):
        s = self.schedule
        owner = ("pair", period, slot, pair)
        if not reserve:
            self.decodes.append((self.lock, period, slot, pair, start))

        def stream(beat, array, block, tiles, write, kind):
            self.stream(beat, array, block, tiles, write, owner + kind, reserve)

        for q in range(TILE_ROWS):
            read = start + s.issue(q)
            row = [(q, u) for u in range(TILE_COLUMNS)]
            column = [(t, q) for t in range(TILE_ROWS)]

            # rows of the newer block
            stream(read, "D", pair, row, False, ("row", q))

            # columns of the older block; history rows are never read
            if pair == 0:
                self.substituted += 0 if reserve else TILE_ROWS
            else:
                stream(read, "D", pair - 1, column, False, ("column", q))

            stream(read + s.row_write, "D", pair, row, True, ("row", q))
            if pair > 0:
                stream(start + s.column_tile_write(q), "D", pair - 1, column, True,
                       ("column", q))

            # register lifetimes: (name, loaded at end of, first use, last use, reloaded)
            if reserve:
                continue
            issue = start + s.issue(q)
            following = start + s.issue(q + 1) if q + 1 < TILE_ROWS else None
            capture = start + s.result(q)
            self.registers.append(("read", issue + 1, issue + s.read_to_input,
                                   issue + s.read_to_input,
                                   following + 1 if following is not None else None))
            if q + 1 < TILE_ROWS:
                self.registers.append(("carry", issue + s.carry_load,
                                       following + s.read_to_input,
                                       following + s.read_to_input,
                                       following + s.carry_load))
            uses = [start + s.issue(q) + s.row_write]
            if pair > 0:
                uses += [start + s.column_tile_write(u) - 1 for u in range(TILE_COLUMNS)
                         if q in s.column_sources(u) and (q != u or not s.hold_columns)]
                if s.hold_columns:
                    uses.append(capture + 1)
            reload = start + s.result(q + 1) if q + 1 < TILE_ROWS else None
            self.registers.append(("result", capture, min(uses), max(uses), reload))
            if s.hold_columns and pair > 0:
                hold = capture + 1
                use = start + s.column_tile_write(q) - 1
                reload = start + s.result(q + 1) + 1 if q + 1 < TILE_ROWS else None
                self.registers.append(("column hold", hold, use, use, reload))
            if pair > 0:
                write = start + s.column_tile_write(q)
                later = start + s.column_tile_write(q + 1) - 1 if q + 1 < TILE_ROWS else None
                self.registers.append(("column write", write - 1, write, write, later))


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
        if len(self.errors[check]) < 4:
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


def order(owner):
    """Model order of a write: the arrival of block j ahead of period j, then the
    decodes by period and, within a period, pairs oldest first."""
    if owner[0] == "arrival":
        return (owner[1], -1)
    return (owner[1], owner[2])


def check_banks(accesses, result):
    used = {}
    for access in accesses:
        beat, array, bank = access[0], access[1], access[2]
        key = (beat, array, bank)
        if key in used:
            other = used[key]
            result.fail("bank", f"beat {beat} {array} bank {bank}: {other[8][0]} block "
                        f"{other[6]} and {access[8][0]} block {access[6]}")
        else:
            used[key] = access
    result.count("tile accesses", len(accesses))


def replay(accesses, result):
    """Replay in beat order against words tagged with the writer and lock."""
    memory = {}
    seen = {}
    life = {}
    checked = 0
    for access in sorted(accesses, key=operator.itemgetter(0, 4)):
        beat, array, bank, address, write, lock, block, tile, owner = access
        word = (array, bank, address)
        content = (lock, block, tile)
        if write:
            if owner[0] == "pair":
                check_masked(access, memory.get(word), seen, result)
                checked += 1
            memory[word] = (content, owner, beat)
        else:
            seen[(lock, owner, array, block, tile)] = memory.get(word)
        span = life.get((word, content))
        if span is None:
            life[(word, content)] = [beat, beat]
        else:
            span[1] = beat
    result.count("tile writes checked", checked)
    return seen, life


def check_masked(access, stored, seen, result):
    """A D write stores the whole tile, so it must be the tile that the writer read,
    with no other write between."""
    beat, array, bank, address, write, lock, block, tile, owner = access
    kind, issue = owner[4], owner[5]
    read = seen.get((lock, owner, "D", block, tile))
    if read is None or stored != read:
        result.fail("merge", f"{kind} write of block {block} tile {tile} is not the tile "
                    f"that its decode read")
    if tile[0 if kind == "row" else 1] != issue:
        result.fail("merge", f"{kind} write of tile {tile} from issue {issue}")


def check_coverage(schedule, result):
    """Every bit of a written tile belongs to a component whose result the write holds."""
    for u in range(TILE_COLUMNS):
        sources = schedule.column_sources(u)
        for column in range(u * TILE, min(COLUMNS, (u + 1) * TILE)):
            if component_issue(column) not in sources:
                result.fail("merge", f"column {column} of tile column {u} is corrected by "
                            f"issue {component_issue(column)}, not held by its write")
            result.count("column bits covered")
        for q in sources:
            if schedule.result(q) >= schedule.column_tile_write(u):
                result.fail("pipeline", f"column write of tile column {u} before the "
                            f"results of issue {q}")
    for q in range(TILE_ROWS):
        if schedule.result(q) >= schedule.issue(q) + schedule.row_write:
            result.fail("pipeline", f"row write of issue {q} before its results")
    rows = {schedule.row_write}
    columns = [schedule.column_tile_write(u) - schedule.issue(u) for u in range(TILE_COLUMNS)]
    result.counts["round trip, row tiles (beats)"] = f"{min(rows)} to {max(rows)}"
    result.counts["round trip, column tiles (beats)"] = f"{min(columns)} to {max(columns)}"
    if schedule.span() > schedule.window:
        result.fail("pipeline", f"last write in window beat {schedule.span() - 1}, "
                    f"window {schedule.window}")


def check_visibility(locks, seen, result):
    """Every read returns what the ordered model gives: the last write of the same
    block and tile by an earlier decode in model order, the arrival for G, and
    the final word for egress."""
    writes = defaultdict(list)
    for lock in locks:
        for access in lock.accesses:
            if access[4] and access[1] == "D":
                writes[(access[5], access[6], access[7])].append(access)
    ordered = {}
    for key, group in writes.items():
        group.sort(key=lambda w: (order(w[8]), w[0]))
        ordered[key] = [order(w[8]) for w in group]
    checked = 0
    for (lock_id, owner, array, block, tile), got in seen.items():
        checked += 1
        if owner[0] == "pair" and array == "D":
            key = (lock_id, block, tile)
            position = bisect.bisect_left(ordered.get(key, []), order(owner))
            if position == 0:
                result.fail("visibility", f"decode {owner[:4]} reads D block {block} tile "
                            f"{tile} before any write")
                continue
            expected = writes[key][position - 1]
            if got is None or got[0] != key or got[1] != expected[8]:
                result.fail("visibility", f"decode {owner[:4]} reads block {block} tile "
                            f"{tile}: RAM gives {got and got[1][:4]}, model gives "
                            f"{expected[8][:4]}")
        elif array == "G":
            if got is None or got[0] != (lock_id, block, tile) or got[1][0] != "arrival":
                result.fail("visibility", f"{owner[0]} reads G block {block} tile {tile} "
                            f"without its arrival")
        else:
            final = writes.get((lock_id, block, tile), [])
            if not final:
                result.fail("visibility", f"egress of block {block} tile {tile} never written")
                continue
            last = max(final, key=lambda w: w[0])
            if got is None or got[1] != last[8] or got[2] != last[0]:
                result.fail("visibility", f"egress of block {block} tile {tile} before "
                            f"its final write")
            if last[8][3] != block + 1 or last[8][1] != block + PAIRS:
                result.fail("visibility", f"egress of block {block} tile {tile}: last write "
                            f"is not the last column decode")
    result.count("reads checked", checked)


def check_egress_order(locks, result):
    """Egress reads a block only after the last write of every tile of it."""
    for lock in locks:
        last = defaultdict(int)
        for access in lock.accesses:
            if access[4] and access[1] == "D":
                last[access[6]] = max(last[access[6]], access[0])
        for (block, t), beat in lock.egress.items():
            if beat + lock.base >= lock.cut:
                continue
            if beat + lock.base <= last[block]:
                result.fail("visibility", f"egress of block {block} tile row {t} in beat "
                            f"{beat + lock.base}, last write in {last[block]}")
            result.count("egress reads checked")


def check_rings(life, result):
    """Tiles that share a word never overlap in time, within a lock and across a flush."""
    words = defaultdict(list)
    for (word, content), (low, high) in life.items():
        words[word].append((low, high, content))
    margins = {}
    for word, ordered in words.items():
        ordered.sort()
        for earlier, later in zip(ordered, ordered[1:]):
            if later[0] <= earlier[1]:
                result.fail("ring", f"{word[0]} bank {word[1]} address {word[2]}: block "
                            f"{later[2][1]} (lock {later[2][0]}) enters at beat {later[0]} "
                            f"before block {earlier[2][1]} leaves at {earlier[1]}")
            margin = later[0] - earlier[1]
            margins[word[0]] = min(margins.get(word[0], margin), margin)
            result.count("ring handovers")
    for array, margin in margins.items():
        result.counts[f"margin, ring handover in {array} (beats)"] = margin


def check_occupancy(lock, low, high, result):
    """Blocks held in each array, a block counting from its first arrival write to
    its last egress read."""
    for array in ("D", "G"):
        spans = {}
        for access in lock.accesses:
            if access[1] != array:
                continue
            begin, end = spans.get(access[6], (access[0], access[0]))
            spans[access[6]] = (min(begin, access[0]), max(end, access[0]))
        first, last = lock.starts[low], lock.starts[high]
        held = [0] * (last - first)
        for begin, end in spans.values():
            for beat in range(max(begin, first), min(end + 1, last)):
                held[beat - first] += 1
        most = max(held)
        per_period = []
        for n in range(low, high):
            begin, end = lock.starts[n] - first, lock.starts[n + 1] - first
            per_period.append(sum(1 for count in held[begin:end] if count == most))
        result.counts[f"blocks held in {array}, at most"] = most
        result.counts[f"beats per period with {most} blocks in {array}"] = \
            f"{min(per_period)} to {max(per_period)}"


def check_registers(locks, result):
    margins = defaultdict(lambda: 1 << 30)
    for lock in locks:
        for name, loaded, first_use, last_use, reloaded in lock.registers:
            if loaded >= first_use:
                result.fail("registers", f"{name} used in beat {first_use} before it is "
                            f"loaded at the end of beat {loaded}")
            if reloaded is not None:
                margins[name] = min(margins[name], reloaded - last_use)
                if reloaded < last_use:
                    result.fail("registers", f"{name} loaded again at the end of beat "
                                f"{reloaded} before its use in beat {last_use}")
            result.count("register lifetimes checked")
    for name, margin in margins.items():
        result.counts[f"margin, {name} register (beats)"] = margin


def arrival_level(lock, written):
    """Most tile rows held; a tile row takes a buffer from the beat that completes
    the row before it until the end of the beat of its write."""
    events = []
    previous = None
    for key in sorted(written):
        begin = lock.arrival_ready(previous) if previous is not None else 0
        events.append((begin, 1))
        events.append((written[key] + 1, -1))
        previous = key
    level = 0
    worst = 0
    for beat, step in sorted(events):
        level += step
        worst = max(worst, level)
    return worst


def egress_level(lock):
    """Most tile rows held by egress, which sends one host beat per beat."""
    level = 0.0
    worst = 0.0
    clock = None
    for beat in sorted(lock.egress.values()):
        if beat + lock.base >= lock.cut:
            continue
        if clock is not None:
            level = max(0.0, level - (beat - clock) * HOST_BITS / (TILE * INFO_COLUMNS))
        level += 1
        clock = beat
        worst = max(worst, level)
    return worst


def check_buffers(schedule, locks, result):
    """Arrival and egress tile row buffers never overflow."""
    decisions = max(arrival_level(lock, lock.arrival) for lock in locks)
    signs = max(arrival_level(lock, lock.signs) for lock in locks)
    egress = max(egress_level(lock) for lock in locks)
    result.counts["arrival decision tile rows held, at most"] = decisions
    result.counts["arrival sign tile rows held, at most"] = signs
    result.counts["egress tile rows held, at most"] = f"{egress:.2f}"
    for name, level, limit in (("decision", decisions, schedule.arrival_rows),
                               ("sign", signs, schedule.arrival_rows),
                               ("egress", egress, schedule.egress_rows)):
        if level > limit:
            result.fail("buffers", f"{name} buffers hold {level:.2f} tile rows, "
                        f"{limit} provided")


def host_beats(lock):
    """(key, first read, last read, sent) of every host beat in egress order, in
    lock beats, egress sending one host beat per beat."""
    beats = []
    sent = None
    for block in range(lock.blocks - 1):
        for host in range(HOST_PER_BLOCK):
            first_row = host * HOST_BITS // INFO_COLUMNS
            end_row = (host * HOST_BITS + HOST_BITS - 1) // INFO_COLUMNS
            first = lock.egress[(block, first_row // TILE)] + lock.base
            last = lock.egress[(block, end_row // TILE)] + lock.base
            sent = last + 1 if sent is None else max(sent + 1, last + 1)
            beats.append(((block, host), first, last, sent))
    return beats


def check_flush(schedule, locks, result):
    """A flush delivers every host beat whose last bits egress has read, and no other."""
    drains = []
    for lock in locks:
        if lock.phase is None:
            continue
        beats = host_beats(lock)
        complete = {key for key, first, last, sent in beats if last < lock.cut}
        left = {key for key, first, last, sent in beats if sent < lock.cut}
        started = {key for key, first, last, sent in beats if first < lock.cut}
        kept = {"complete": complete, "sent": left, "started": started}[schedule.flush_egress]
        waiting = complete - left
        result.counts[f"host beats waiting at a flush in period beat {lock.phase}"] = \
            len(waiting)
        if complete - kept:
            result.fail("flush", f"flush in period beat {lock.phase} drops "
                        f"{len(complete - kept)} host beats whose last bits were read")
        if kept - complete:
            result.fail("flush", f"flush in period beat {lock.phase} delivers "
                        f"{len(kept - complete)} host beats not read in full")
        drains += [sent - lock.cut for key, first, last, sent in beats if key in waiting]
    if drains:
        result.counts["beats to empty egress after a flush, at most"] = max(drains)


def check_periods(schedule, result):
    lengths = [period_start(n + 1, schedule) - period_start(n, schedule)
               for n in range(3 * BLOCKS_PER_FRAME)]
    result.counts["period lengths (beats)"] = f"{min(lengths)} to {max(lengths)}"
    busy = (PAIRS - 1) * schedule.window + schedule.span()
    result.counts["pair decodes per period (beats)"] = busy
    if busy > min(lengths):
        result.fail("periods", f"five pair decodes of {busy} beats exceed a "
                    f"period of {min(lengths)} beats")


# =============================================================================
# Storage and latency
# =============================================================================
def storage(schedule, lock, low, high):
    rows = []
    beats = lock.starts[high] - lock.starts[low]
    for array in ("D", "G"):
        name, words, bits, area = SHAPES[array]
        banks = defaultdict(set)
        count = 0
        for access in lock.accesses:
            if access[1] != array:
                continue
            banks[access[2]].add(access[3])
            if lock.starts[low] <= access[0] < lock.starts[high]:
                count += 1
        used = sum(len(addresses) for addresses in banks.values())
        rows.append((array, name, len(banks), used, len(banks) * words,
                     len(banks) * area, count / (len(banks) * beats)))
    return rows


def egress_beats(schedule, lock, low, high, result):
    """Period beats of the egress reads in the steady state."""
    beats = []
    for n in range(low, high):
        block = n - schedule.egress_period
        beats += [lock.egress[(block, t)] - lock.starts[n] for t in range(TILE_ROWS)]
    result.counts["egress reads, period beats"] = f"{min(beats)} to {max(beats)}"


def latency(schedule, lock):
    """Beats from the first line beat of a host beat to the egress read of its last
    bits, and to the beat in which it leaves egress at one host beat per beat, over
    the blocks of one frame in the steady state."""
    read_span = []
    send_span = []
    sent = None
    for block in range(1, 2 * BLOCKS_PER_FRAME):
        position = block % BLOCKS_PER_FRAME
        frame_base = FRAME_BEATS * (block // BLOCKS_PER_FRAME)
        for host in range(HOST_PER_BLOCK):
            first = host * HOST_BITS
            row, column = divmod(first, INFO_COLUMNS)
            begin = frame_base + line_beat(position * BLOCK_BITS + row * COLUMNS + column)
            end_row = (first + HOST_BITS - 1) // INFO_COLUMNS
            read = lock.egress[(block, end_row // TILE)]
            sent = read + 1 if sent is None else max(sent + 1, read + 1)
            if block >= BLOCKS_PER_FRAME:
                read_span.append(read - begin)
                send_span.append(sent - begin)
    return (min(read_span), max(read_span)), (min(send_span), max(send_span))


# =============================================================================
# Run
# =============================================================================
def run(schedule, frames, flush_block, flush_phases, gap, relock_blocks=BLOCKS_PER_FRAME,
        first_only=False):
    """One lock per flush phase, each flushed in period frames * 8 + flush_block - 1
    and relocked gap beats later, then a last lock of relock_blocks blocks."""
    result = Result(first_only)
    try:
        return checked_run(schedule, frames, flush_block, flush_phases, gap, relock_blocks, result)
    except Caught:
        return result, []


def checked_run(schedule, frames, flush_block, flush_phases, gap, relock_blocks, result):
    blocks = frames * BLOCKS_PER_FRAME
    check_periods(schedule, result)
    check_coverage(schedule, result)

    locks = []
    base = 0
    for index, phase in enumerate(flush_phases):
        cut = base + period_start(blocks + flush_block - 1, schedule) + phase
        locks.append(Lock(schedule, index, base, blocks + flush_block + 1, cut, phase).build())
        base = cut + gap
    locks.append(Lock(schedule, len(flush_phases), base, relock_blocks, 1 << 40).build())
    result.count("in-flight accesses cancelled by flushes", sum(lock.cancelled for lock in locks))
    result.count("history reads substituted", sum(lock.substituted for lock in locks))
    result.count("pair decodes", sum(len(lock.decodes) for lock in locks))
    accesses = [access for lock in locks for access in lock.accesses]

    check_banks(accesses, result)
    seen, life = replay(accesses, result)
    check_visibility(locks, seen, result)
    check_egress_order(locks, result)
    check_rings(life, result)
    check_registers(locks, result)
    check_buffers(schedule, locks, result)
    check_flush(schedule, locks, result)
    return result, locks


def print_result(title, result):
    print(f"{title}: {'PASS' if result.passed else 'FAIL'}")
    for name in sorted(result.counts):
        print(f"  {name:<44} {result.counts[name]}")
    for check, texts in sorted(result.errors.items()):
        for text in texts:
            print(f"  {check}: {text}")


def print_storage(rows):
    print("storage in the steady state of the first lock")
    print(f"  {'array':<6} {'macro':<18} {'macros':>6} {'words used':>17} {'used':>6} "
          f"{'area (um2)':>11} {'per macro and beat':>19}")
    total = [0, 0, 0, 0.0, 0.0]
    for array, name, macros, used, provided, area, rate in rows:
        print(f"  {array:<6} {name:<18} {macros:>6} {used:>7} / {provided:<7} "
              f"{100 * used / provided:>5.1f}% {area:>11,.0f} {rate:>19.3f}")
        total[0] += macros
        total[1] += used
        total[2] += provided
        total[3] += area
        total[4] += rate * macros
    print(f"  {'total':<6} {'':<18} {total[0]:>6} {total[1]:>7} / {total[2]:<7} "
          f"{100 * total[1] / total[2]:>5.1f}% {total[3]:>11,.0f} {total[4] / total[0]:>19.3f}")


def mutants():
    return {
        "row write one beat later": dict(row_write=10),
        "column write one beat earlier": dict(column_write=9),
        "breaks of one beat": dict(gap=1),
        "pair windows of 47 beats": dict(window=47),
        "pair windows of 46 beats": dict(window=46),
        "no column hold register": dict(hold_columns=False),
        "carry columns loaded with the read register": dict(carry_load=1),
        "periods start 250 beats early": dict(period_lead=250),
        "D with six buffer positions": dict(hard_buffers=6),
        "D with four buffer positions": dict(hard_buffers=4),
        "G ring of six blocks": dict(sign_buffers=6),
        "arrival writes without waiting for free banks": dict(arrival_waits=False),
        "egress one window early": dict(egress_start=0),
        "egress a period early": dict(egress_period=4),
        "one arrival tile row buffer": dict(arrival_rows=1),
        "egress reads every 6 beats into one buffer": dict(egress_pitch=6, egress_rows=1),
        "word decoder one beat slower": dict(word_latency=7),
        "flush clears the egress tile rows": dict(flush_egress="sent"),
        "flush keeps the host beat being assembled": dict(flush_egress="started"),
        "G buffer handed over by block": dict(sign_handover="block"),
    }


def egress_table(schedule):
    """Period beat of the egress read of each tile row, by the period's block
    position in the frame, from the steady state, which repeats every frame."""
    lock = Lock(schedule, 0, 0, 5 * BLOCKS_PER_FRAME, 1 << 40).build()
    table = []
    for position in range(BLOCKS_PER_FRAME):
        beats = set()
        for n in range(schedule.egress_period, 4 * BLOCKS_PER_FRAME):
            if n % BLOCKS_PER_FRAME == position:
                beats.add(tuple(lock.egress[(n - schedule.egress_period, t)] - lock.starts[n]
                                for t in range(TILE_ROWS)))
        if len(beats) != 1:
            raise SystemExit(f"egress reads of block position {position} differ between frames")
        table.append(beats.pop())
    return table


def print_egress_table(schedule):
    print("// " + "=" * 77)
    print("// stc_win_egress.svh : egress read beats of the staircase schedule")
    print("// " + "=" * 77)
    print("// Generated by dv/model/yf_stc_win_check.py --egress-table.")
    print()
    print("localparam logic [7:0][31:0][8:0] EGRESS_READ = '{")
    rows = egress_table(schedule)
    for position in reversed(range(BLOCKS_PER_FRAME)):
        beats = ", ".join(f"9'd{beat}" for beat in reversed(rows[position]))
        end = "," if position else ""
        print(f"    '{{{beats}}}{end}")
    print("};")


def run_fault(job):
    mutant, args = job
    result, _ = run(mutant, 1, 1, args.flush_phase[-1:], args.gap, relock_blocks=7,
                    first_only=True)
    return list(result.errors)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--frames", type=int, default=2, help="whole frames per lock")
    parser.add_argument("--flush-block", type=int, default=3, help="block of the flush")
    parser.add_argument("--flush-phase", type=int, nargs="+", default=[137, 156],
                        help="flush beat in its period, one lock each")
    parser.add_argument("--gap", type=int, default=3001, help="beats from flush to relock")
    parser.add_argument("--self-test", action="store_true", help="also run broken schedules")
    parser.add_argument("--egress-table", action="store_true",
                        help="print the egress read beats for the window proof and stop")
    args = parser.parse_args()
    begin = time.time()

    schedule = Schedule()
    if args.egress_table:
        print_egress_table(schedule)
        return 0
    result, locks = run(schedule, args.frames, args.flush_block, args.flush_phase, args.gap)
    frame = (BLOCKS_PER_FRAME, 2 * BLOCKS_PER_FRAME)
    check_occupancy(locks[0], *frame, result)
    egress_beats(schedule, locks[0], *frame, result)
    print_result("schedule", result)
    print_storage(storage(schedule, locks[0], BLOCKS_PER_FRAME, 2 * BLOCKS_PER_FRAME - 1))
    (best, worst), (first, last) = latency(schedule, locks[0])
    print(f"first line beat of a host beat to egress read of its last bits: "
          f"{best} to {worst} beats")
    print(f"first line beat of a host beat to the beat it leaves egress: "
          f"{first} to {last} beats")
    total = FRONT_CYCLES + last + BACK_CYCLES
    print(f"line in to host out with the allocations: {total} cycles, "
          f"limit {LATENCY_LIMIT}")
    passed = result.passed and total <= LATENCY_LIMIT

    if args.self_test:
        faults = mutants()
        jobs = [(dataclasses.replace(schedule, **change), args) for change in faults.values()]
        with multiprocessing.Pool(WORKERS) as pool:
            outcomes = pool.map(run_fault, jobs)
        for name, errors in zip(faults, outcomes):
            kinds = ", ".join(sorted(errors)) or "nothing"
            print(f"deliberate fault '{name}': {'caught' if errors else 'MISSED'} ({kinds})")
            passed = passed and bool(errors)

    print(f"run time {time.time() - begin:.0f} s")
    print("result:", "PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
