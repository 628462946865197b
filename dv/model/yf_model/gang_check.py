#!/usr/bin/env python3
# =============================================================================
# gang_check.py : pair test stimulus and pair scoreboard
# =============================================================================
"""Stimulus and scoreboard of the pair tests of tb_gang (yf_gang_pair).

tb_gang reads and writes the files of the matching test of tb_top once per
instance, in the format of tb_top, with _p (primary) or _s (secondary) ahead
of the extension. rx_runs.txt is written once and holds the starts, stops
and resets of the pair receive direction.

==========================  ======================================
File of each instance       Written by
==========================  ======================================
``line_llr_p.hex``          gen, without skew
``line_bursts_p.txt``       gen, when bursts are planted
``line_rx_p.log``           tb_gang, every line beat taken
``host_rx_p.hex``           tb_gang, host RX beats with tuser
``host_p.hex``              tb_gang, accepted host TX beats
``line_p.hex``              tb_gang, line TX beats
==========================  ======================================

tb_gang delays each line by +LINE_SKEW_P and +LINE_SKEW_S beats and adds
gaps with +LINE_GAP_PCT_P and +LINE_GAP_PCT_S. The check takes the skew from
the cycles of the line logs. tb_results.txt holds the records of tb_top with
_p or _s appended to the key (counters_p, inject_s, alarm_poll_s), and the
gang registers as given below, with the value in decimal or 0x hex.

==================================  ============================
Record                              Access
==================================  ============================
``gang_status_p CYCLE VALUE``       read of ``GANG_STATUS``
``gang_lead_p CYCLE VALUE``         read of ``GANG_LEAD``
``gang_int_status_p CYCLE VALUE``   read of ``GANG_INT_STATUS``
``gang_int_clear_p CYCLE``          W1C of ``GANG_INT_STATUS``
==================================  ============================
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

import yf_tx_check  # noqa: E402
from yf_model import galois_check, gang, rx, rx_check, rx_counters, tx  # noqa: E402
from yf_model.hexio import read_host_file, read_line_file  # noqa: E402

ROLES = gang.ROLES
NAMES = {"p": "primary", "s": "secondary"}
PARTNER = {"p": "s", "s": "p"}

LATENCY_LIMIT = gang.LATENCY_LIMIT
RECOVERY_FRAMES = 4

GANG_FORMED = 1 << 1
GANG_LOCKED = 1 << 2
GANG_LEAD_VALID = 1 << 3
GANG_RX_RUN = 1 << 5
STATUS_RX_LOCKED = 1 << 4
INT_RECEIVE = rx_counters.INT_RX_LOCK | rx_counters.INT_RX_LOCK_LOSS | rx_counters.INT_RX_LOS | \
    rx_counters.INT_FIFO_DROP
INT_LEAD = 1 << 1
INT_FLUSH = 1 << 2
INT_LOCK = 1 << 3

# A register read is compared with the model only when no pair event lies
# this close to it, as for the counter snapshots.
QUIET_BEFORE = rx_counters.QUIET_BEFORE
QUIET_AFTER = rx_counters.QUIET_AFTER

# tb_gang takes the end snapshot after o_rx_tvalid has stayed low for 600
# cycles, so both FIFOs are empty this many cycles before its access phase.
IDLE_MARGIN = 10


def suffixed(path, role):
    stem, extension = os.path.splitext(path)
    return "%s_%s%s" % (stem, role, extension)


# =============================================================================
# Stimulus
# =============================================================================
def line_option(text):
    role, _, rest = text.partition(":")
    if role not in ROLES:
        raise argparse.ArgumentTypeError("%s does not start with p: or s:" % text)
    return role, tuple(float(word) if "." in word else int(word) for word in rest.split(":"))


def generate(options):
    rng = np.random.default_rng(options.seed)
    host = {role: rng.integers(0, 2, size=(options.frames * tx.FRAME_HOST_BEATS, tx.BEAT_W),
                               dtype=np.uint8) for role in ROLES}
    bits = dict(zip(ROLES, gang.pair_lines(host["p"], host["s"])))
    start = int(rng.integers(0, rx.FRAME_BEATS - 100)) * rx.BEAT_W + int(rng.integers(0, rx.BEAT_W))
    noise = {"p": options.esn0_p, "s": options.esn0_s}

    for role in ROLES:
        flat = bits[role].reshape(-1)
        llr = rx.clean_llrs(flat)
        if noise[role] is not None:
            noisy = rx.awgn_llrs(flat, noise[role], rng, metric=options.metric)
            first = options.noisy_from * rx.FRAME_POSITIONS
            llr[first:] = noisy[first:]
        for line, (frame,) in options.faw_miss:
            if line == role:
                llr[frame * rx.FRAME_POSITIONS + tx.DATA_POSITIONS[:tx.FAW_W]] = 0
        spans = [rx_check.add_burst(llr, flat, frame, row, length, rng)
                 for line, (frame, row, length) in options.burst if line == role]
        if spans:
            with open(suffixed("line_bursts.txt", role), "w") as handle:
                for span in spans:
                    handle.write("braided_block_row %d %d\n" % (
                        (span.min() - start) // rx.BEAT_W, (span.max() - start) // rx.BEAT_W))

        llr = llr[start:]
        count = len(llr) // rx.BEAT_W
        if options.beats:
            count = min(count, options.beats)
        words = rx.llr_words(llr[:count * rx.BEAT_W].reshape(count, rx.BEAT_W))
        with open(suffixed("line_llr.hex", role), "w") as handle:
            handle.write("\n".join(words) + "\n")
        print("%s line: %d frames, %d line beats from line bit %d, Es/N0 %s" % (
            NAMES[role], options.frames, count, start, noise[role]))
    np.savez_compressed("gang_source.npz", host_p=host["p"], host_s=host["s"], bits_p=bits["p"],
                        bits_s=bits["s"], start=start)
    return 0


# =============================================================================
# Testbench records
# =============================================================================
def read_records(path="tb_results.txt"):
    with open(path) as handle:
        return [line.split() for line in handle if line.split()]


def role_records(records, role):
    """Records of one instance with the suffix of the key removed."""
    tail = "_" + role
    return [[words[0][:-len(tail)]] + words[1:] for words in records if words[0].endswith(tail)]


def write_view(records, role):
    """tb_results.txt as tb_top would write it for one instance."""
    path = "tb_results_view_%s.txt" % role
    with open(path, "w") as handle:
        for words in role_records(records, role):
            handle.write(" ".join(words) + "\n")
    return path


def register_reads(records, role, key):
    return [(int(words[1]), int(words[2], 0)) for words in role_records(records, role)
            if words[0] == key]


# =============================================================================
# Counters by line
# =============================================================================
class PairEvents(rx_counters.Events):
    """Counted events of one instance of the pair: row counts of its line,
    frame starts, losses and locks of its line, and the host beats of its
    half. The pair decides whether a beat near a flush is certain.

    A beat left out before a received beat of its own run was dropped at a
    full FIFO. One left out after the last received beat of its run is
    counted as gang.stop_drop gives, in one of several cycles.
    """

    def __init__(self, pair, view, rows, expected, out_cycle, out_user, out_data, arrival,
                 resets=(), empty=()):
        framer = view.framer
        self.model = framer
        self.pair = pair
        self.rows = rows
        self.frames = list(framer.frame_starts)
        self.losses = [e.cycle for e in framer.events if e.kind in ("loss", "los")]
        self.los = [e.cycle for e in framer.events if e.kind == "los"]
        self.locks = [lock["cycle"] for lock in framer.locks]
        self.framer_optional = {(beat.lock, beat.cycle): beat.optional for beat in view.beats}
        self.arrival = arrival
        self.resets = list(resets)
        self.empty = list(empty)
        self.failed = []
        self.drops = []
        self.stop_drops = []    # (cycles it can be counted in, certain)
        self.unmatched = self._deliveries(expected, out_cycle, out_user, out_data)

    def _certain(self, beat):
        if not beat.optional:
            return True
        if self.framer_optional.get((beat.lock, beat.cycle), True):
            return False
        end = self.pair.locks[beat.lock].get("end_cycle")
        return end is not None and end - beat.cycle > gang.FLUSH_MARGIN

    def _left_at_stop(self, beat):
        self.stop_drops.append(gang.stop_drop(beat, self._certain(beat), self.arrival,
                                              self.resets, self.empty))

    def _deliveries(self, expected, out_cycle, out_user, out_data):
        next_beat = 0
        for index in range(len(out_data)):
            start = next_beat
            while next_beat < len(expected) and \
                    not np.array_equal(out_data[index], expected[next_beat].data):
                next_beat += 1
            if next_beat >= len(expected):
                return len(out_data) - index
            received = expected[next_beat]
            skipped = expected[start:next_beat]
            after_drop = False
            for beat in skipped:
                if beat.end == received.end:
                    self.drops.append((beat.cycle, self._certain(beat)))
                    after_drop |= self._certain(beat)
                else:
                    self._left_at_stop(beat)
            flag = received.flag or after_drop
            if flag or skipped:
                self.failed.append((int(out_cycle[index]), bool(flag)))
            next_beat += 1
        for beat in expected[next_beat:]:
            self._left_at_stop(beat)
        return 0

    def counts(self, since, until):
        allowed = super().counts(since, until)
        low, high = allowed["drops"][0], allowed["drops"][-1]
        for cycles, certain in self.stop_drops:
            inside = [since <= cycle < until for cycle in cycles]
            low += int(certain and all(inside))
            high += int(any(inside))
        allowed["drops"] = list(range(low, high + 1))
        return allowed

    def near(self, cycle):
        close = super().near(cycle)
        for cycles, _ in self.stop_drops:
            close += ["FIFO drop at a stop in cycle %d" % event for event in cycles
                      if cycle - QUIET_BEFORE <= event < cycle + QUIET_AFTER]
        return close


def own_resets(runs, role):
    return sorted(cycle for kind, cycle in runs if kind == "reset_" + role)


def empty_cycles(records, role):
    """Cycles in which the output FIFO of an instance is empty, because
    o_rx_tvalid of the pair is low and the halves hold the same beats."""
    return [int(words[2]) - IDLE_MARGIN for words in role_records(records, role)
            if words[0] == "counters" and words[1] == "end"]


def pair_events(pair, views, expected, outputs, stimuli, runs, records):
    rows = gang.line_rows(views)
    arrival = gang.ArrivalLimit(pair, stimuli)
    return {role: PairEvents(pair, views[role], rows[role], expected[role], *outputs[role],
                             arrival, own_resets(runs, role), empty_cycles(records, role))
            for role in ROLES}


def check_counters(report, role, events, records):
    """Every snapshot of an instance against the model. The counters count
    from the last clear, or from the instance's own i_rst_n when that came
    later, because the reset clears them and discards every event that the
    instance had not yet counted."""
    snapshots = [dict(label=words[1], cycle=int(words[2]), clear=bool(int(words[3])),
                      values=[int(v) for v in words[4:12]])
                 for words in role_records(records, role) if words[0] == "counters"]
    report.check(len(snapshots) >= 1, "%s: no counter snapshot logged" % NAMES[role])
    since = 0
    for snapshot in snapshots:
        cycle = snapshot["cycle"]
        since = max([since] + [reset for reset in events.resets if reset < cycle])
        close = events.near(cycle)
        report.check(not close, "%s snapshot %s in cycle %d is too close to %s" % (
            NAMES[role], snapshot["label"], cycle, ", ".join(close[:3])))
        allowed = events.counts(since, cycle)
        seen = snapshot["values"]
        print("%s snapshot %s, cycles %d to %d: read %s" % (
            NAMES[role], snapshot["label"], since, cycle, " ".join(str(v) for v in seen)))
        print("  model: rows by line %s, failed %s, frames %s, losses %s, drops %s" % (
            allowed["rows"], rx_counters.short(allowed["failed"]), allowed["frames"],
            allowed["losses"], rx_counters.short(allowed["drops"])))
        report.check(tuple(seen[rx_counters.ONES:rx_counters.UNCORRECTABLE + 1]) in allowed["rows"],
                     "%s snapshot %s: corrected ones, zeros and uncorrectable %s, model %s" % (
                         NAMES[role], snapshot["label"], seen[:3], allowed["rows"]))
        for number, key in ((rx_counters.FAILED_BEATS, "failed"), (rx_counters.RX_FRAMES, "frames"),
                            (rx_counters.LOCK_LOSSES, "losses"), (rx_counters.FIFO_DROPS, "drops")):
            report.check(seen[number] in allowed[key], "%s snapshot %s: %s reads %d, model %s" % (
                NAMES[role], snapshot["label"], rx_counters.COUNTER_NAMES[number], seen[number],
                rx_counters.short(allowed[key])))
        if snapshot["clear"]:
            since = cycle


# =============================================================================
# Gang registers
# =============================================================================
def pair_state(pair, cycle):
    """Whether the pair is locked after `cycle`, and whether that is decided."""
    locked = any(lock["cycle"] <= cycle < lock.get("end_cycle", 1 << 62) for lock in pair.locks)
    edges = [lock["cycle"] for lock in pair.locks] + \
        [lock["end_cycle"] for lock in pair.locks if "end_cycle" in lock]
    decided = not any(cycle - QUIET_BEFORE <= edge < cycle + QUIET_AFTER for edge in edges)
    return locked, decided


def check_registers(report, pair, records):
    """GANG_STATUS.LOCKED, GANG_LEAD and the LEAD, FLUSH and LOCK causes
    against the pair model, at reads away from pair events."""
    for role in ROLES:
        for cycle, value in register_reads(records, role, "gang_status"):
            locked, decided = pair_state(pair, cycle)
            print("%s GANG_STATUS in cycle %d: 0x%02x, model locked %d%s" % (
                NAMES[role], cycle, value, locked, "" if decided else " (near a change)"))
            if decided:
                report.check(bool(value & GANG_LOCKED) == locked,
                             "%s GANG_STATUS.LOCKED %d in cycle %d, model %d" % (
                                 NAMES[role], bool(value & GANG_LOCKED), cycle, locked))
        for cycle, value in register_reads(records, role, "gang_lead"):
            lead = value - (1 << 16) if value & 0x8000 else value
            near = {value for at, value in pair.leads if cycle - QUIET_BEFORE <= at <= cycle}
            print("%s GANG_LEAD in cycle %d: %d, model %s" % (NAMES[role], cycle, lead,
                                                             sorted(near)[:8]))
            if near:
                low, high = min(near), max(near)
                saturated = max(-32768, min(32767, low)), max(-32768, min(32767, high))
                report.check(saturated[0] <= lead <= saturated[1],
                             "%s GANG_LEAD %d in cycle %d, model %d to %d" % (
                                 NAMES[role], lead, cycle, low, high))
        clears = [int(words[1]) for words in role_records(records, role)
                  if words[0] == "gang_int_clear"]
        for cycle, value in register_reads(records, role, "gang_int_status"):
            since = max([c for c in clears if c < cycle], default=0)
            for bit, kind, name in ((INT_LEAD, "lead", "LEAD"), (INT_LOCK, "lock", "LOCK"),
                                    (INT_FLUSH, "flush", "FLUSH")):
                times = [at for at, what, _ in pair.events if what == kind]
                sure = any(since + QUIET_AFTER <= at < cycle - QUIET_BEFORE for at in times)
                maybe = any(since - QUIET_BEFORE <= at < cycle + QUIET_AFTER for at in times)
                if sure or not maybe:
                    report.check(bool(value & bit) == sure,
                                 "%s GANG_INT_STATUS.%s %d in cycle %d, model %d" % (
                                     NAMES[role], name, bool(value & bit), cycle, sure))
            print("%s GANG_INT_STATUS in cycle %d: 0x%02x" % (NAMES[role], cycle, value))


# =============================================================================
# Transmit lines
# =============================================================================
def check_tx(report, options, records):
    """Both line TX captures against the pair transmit model, bit by bit."""
    lines = {role: read_line_file(suffixed("line.hex", role)) for role in ROLES}
    hosts = {role: read_host_file(suffixed("host.hex", role)) for role in ROLES}
    segments = sorted(set(lines["p"][0].tolist()))
    report.check(segments == list(range(options.segments)),
                 "line TX beats in segments %s, expected 0 to %d" % (segments, options.segments - 1))
    report.check(np.array_equal(lines["p"][1], lines["s"][1]) and
                 np.array_equal(lines["p"][0], lines["s"][0]),
                 "the two line TX captures differ in their segments or cycles")
    report.check(np.array_equal(hosts["p"][1], hosts["s"][1]),
                 "the two instances accept host beats in different cycles")
    injections = {}
    for role in ROLES:
        entries = [tuple(int(word) for word in words[1:6])
                   for words in role_records(records, role) if words[0] == "inject"]
        injections[role] = argparse.Namespace(inject=entries, modes=["braided"] * options.segments)
    spans = []

    for number in segments:
        pick = {role: lines[role][0] == number for role in ROLES}
        cycles = lines["p"][1][pick["p"]]
        spans.append((int(cycles[0]), int(cycles[-1])))
        report.check(bool(np.all(np.diff(cycles) == 1)),
                     "segment %d: line TX beats are not in consecutive cycles" % number)
        sent, clean, masks, periods = {}, {}, {}, {}
        for role in ROLES:
            report.check(bool(np.all(lines[role][3][pick[role]] == tx.PILOT_MASK_BITS)),
                         "segment %d: %s pilot mask differs from symbols 0, 32, 64, 96" % (
                             number, NAMES[role]))
            sent[role] = lines[role][2][pick[role]]
            masks[role], periods[role] = yf_tx_check.injected(number, cycles, injections[role])
            clean[role] = sent[role] ^ masks[role]
        own = dict(zip(ROLES, gang.own_codes(clean["p"], clean["s"])))

        sequences, zeros = {}, {}
        for role in ROLES:
            accepted = hosts[role][2][hosts[role][0] == number]
            recovered, known = tx.host_from_line(own[role])
            sequence, kinds, error = yf_tx_check.align(recovered, known, accepted)
            report.check(error is None, "segment %d %s: %s" % (number, NAMES[role], error))
            consumed = kinds.count("host")
            zeros[role] = [index for index, kind in enumerate(kinds) if kind == "zero"]
            fill = list(accepted[consumed:])
            sequences[role] = np.array(sequence + fill, dtype=np.uint8).reshape(-1, tx.BEAT_W)
            print("segment %d %s: %d line beats, %d host beats on the line, %d zero beats" % (
                number, NAMES[role], len(cycles), consumed, kinds.count("zero")))
            report.check(consumed > 0, "segment %d %s: no accepted host beat reached the line" % (
                number, NAMES[role]))

        report.check(zeros["p"] == zeros["s"], "segment %d: the instances put zero beats at "
                     "different host beat positions" % number)

        expected = dict(zip(ROLES, gang.pair_lines(sequences["p"], sequences["s"], len(cycles))))
        for role in ROLES:
            expected[role] = expected[role][:len(cycles)]
            differ = np.flatnonzero((expected[role] != clean[role]).any(axis=1))
            report.check(len(differ) == 0, "segment %d %s: %d line beats differ from the pair model, "
                         "first beat %s in cycle %s" % (
                             number, NAMES[role], len(differ), differ[:1],
                             cycles[differ[:1]] if len(differ) else None))
            yf_tx_check.check_rate(report, number, periods[role], sent[role],
                                   expected[role], masks[role])
            array, complete = tx.lane_arrays_from_line(own[role])
            words, labels = galois_check.components_from_array(array, complete)
            bad = galois_check.check_components(words)
            report.check(len(words) > 0 and not bad, "segment %d %s: %d of %d components fail "
                         "the parity check with galois" % (number, NAMES[role], len(bad), len(words)))
    return spans


# =============================================================================
# Receive scoreboard
# =============================================================================
def receive_inputs(options, runs):
    """Line beats taken by each receiver, with their cycles and the LLRs."""
    if options.mode == "loopback":
        result = {}
        for role in ROLES:
            _, cycles, bits, _ = read_line_file(suffixed("line.hex", role))
            result[role] = (cycles, rx.clean_llrs(bits))
        return result
    return {role: rx_check.read_line_log(suffixed("line_rx.log", role)) for role in ROLES}


def sent_host(options, pair, role, beat):
    """Host beat that the transmitter put at the position of a predicted beat,
    or None where the source is unknown."""
    if options.source is None:
        return None
    frame = pair.locks[beat.lock]["count"] + beat.frame
    index = frame * tx.FRAME_HOST_BEATS + beat.position
    host = options.source["host_" + role]
    return host[index] if index < len(host) else None


def scoreboard(report, options, pair, role, expected, output, runs):
    out_cycle, out_user, out_data = output
    after_optional = set()
    if options.mode in ("counters", "backpressure"):
        after_optional = rx_check.after_optional_skips(expected, out_data)
        pairs, _ = rx_check.match_with_drops(report, expected, out_user, out_data)
    else:
        unknown = rx_check.mark_lost_at_end(expected, out_data, out_cycle)
        pairs, skipped = rx_check.match_in_order(report, expected, out_data,
                                                 lambda beat: beat.optional or beat.lost)
        rx_check.check_lost_at_end(report, pairs, skipped, unknown)
    rx_check.check_stopped_output(report, runs, out_cycle)

    clean = options.mode in ("clean", "events", "latency", "recovery", "no_pair", "unlocked")
    wrong = 0
    for beat, index in pairs:
        where = rx_check.check_beat(report, beat, index, out_cycle, out_data, out_user,
                                    index in after_optional)
        sent = sent_host(options, pair, role, beat)
        if sent is not None and not out_user[index]:
            differ = int((out_data[index] != sent).sum())
            wrong += int(differ > 0)
            if clean:
                report.check(differ == 0, "%s %s: %d wrong bits without tuser on an error-free "
                             "line" % (NAMES[role], where, differ))
    print("%s: %d host beats compared with the model, %d unflagged beats differ from the "
          "transmitted ones" % (NAMES[role], len(pairs), wrong))
    return pairs


# =============================================================================
# Latency
# =============================================================================
def check_latency(report, options, pair, stimuli, matched):
    """Latency from the later of the two line beats that carry the first bit
    of a host beat, for host beats whose lines were valid in every cycle."""
    first_position, _ = rx_check.host_beat_positions()
    positions = {}
    values = []
    for role in ROLES:
        out_cycle = matched[role][1]
        for beat, index in matched[role][0]:
            later = 0
            steady = True
            for line in ROLES:
                cycles, base = gang.line_beat_cycles(pair, line, stimuli[line], beat.lock)
                number = (base + beat.frame * rx.FRAME_POSITIONS + first_position[beat.position]) \
                    // rx.BEAT_W
                if number >= len(cycles):
                    steady = False
                    break
                leave = int(out_cycle[index])
                steady &= bool(stimuli[line].valid[cycles[number]:leave + 1].all())
                later = max(later, int(cycles[number]))
            if not steady:
                continue
            latency = int(out_cycle[index]) - later
            values.append(latency)
            positions.setdefault((role, beat.position), set()).add(latency)
            report.check(latency <= LATENCY_LIMIT, "%s lock %d frame %d host beat %d: %d cycles "
                         "from the later line beat of its first bit" % (
                             NAMES[role], beat.lock, beat.frame, beat.position, latency))
    moving = [key for key, seen in positions.items() if len(seen) > 1]
    print("latency from the later line, %d host beats with both lines valid in every cycle: "
          "%s to %s cycles, %d positions measured, %d of them vary" % (
              len(values), min(values, default=None), max(values, default=None), len(positions),
              len(moving)))
    report.check(len(positions) > tx.FRAME_HOST_BEATS, "only %d host beat positions of both "
                 "halves measured with both lines valid in every cycle" % len(positions))
    report.check(not moving, "latency differs between frames for %d host beat positions" %
                 len(moving))


# =============================================================================
# Mode checks
# =============================================================================
def check_no_pair(report, pair, outputs, records):
    """A lead beyond the limit or a counter difference never pairs, sets the
    LEAD cause, and nothing unflagged leaves."""
    report.check(not pair.locks, "the pair model locks at cycles %s" % [
        lock["cycle"] for lock in pair.locks])
    leads = [cycle for cycle, kind, _ in pair.events if kind == "lead"]
    report.check(bool(leads), "the lead of the model never goes beyond %d beats" % gang.LEAD_MAX)
    for role in ROLES:
        out_cycle, out_user, _ = outputs[role]
        unflagged = int((out_user == 0).sum())
        report.check(unflagged == 0, "%s: %d of %d host beats left unflagged" % (
            NAMES[role], unflagged, len(out_user)))
        reads = register_reads(records, role, "gang_int_status")
        late = [value for cycle, value in reads if leads and cycle > leads[0] + QUIET_BEFORE]
        report.check(bool(late) and all(value & INT_LEAD for value in late),
                     "%s: GANG_INT_STATUS reads after the lead went beyond the limit %s, LEAD "
                     "must be set in every one" % (NAMES[role], ["0x%02x" % v for v in late]))
    print("model: lead beyond the limit from cycle %s, values %s" % (
        leads[:1], sorted({lead for _, lead in pair.leads})[:6]))


def check_unlocked(report, pair, inputs, outputs, runs, records):
    """Neither line finds the FAW of its port's role, as with swapped lines:
    both receivers stay unlocked in a formed pair, no line has a position,
    and no host beat leaves."""
    for role in ROLES:
        framer = pair.framers[role]
        report.check(not framer.locks, "the model locks the line on the %s port in cycles %s" % (
            NAMES[role], [lock["cycle"] for lock in framer.locks]))
    report.check(not pair.locks and not pair.leads and not pair.events,
                 "the pair model locks, positions a line or flushes: locks %s, events %s" % (
                     [lock["cycle"] for lock in pair.locks], pair.events[:4]))
    last_beat = max(int(cycles.max(initial=0)) for cycles, _ in inputs.values())
    running = [(start, stop) for (kind, start), (_, stop) in zip(runs, runs[1:])
               if kind == "start"]

    for role in ROLES:
        report.check(len(outputs[role][0]) == 0, "%s: %d host beats left without a lock" % (
            NAMES[role], len(outputs[role][0])))
        status = register_reads(records, role, "status")
        report.check(bool(status) and all(not value & STATUS_RX_LOCKED for _, value in status),
                     "%s STATUS reads %s, RX_LOCKED must be 0 in every one" % (
                         NAMES[role], ["0x%x" % value for _, value in status]))
        causes = register_reads(records, role, "int_status")
        report.check(bool(causes) and all(not value & INT_RECEIVE for _, value in causes),
                     "%s INT_STATUS reads %s, RX_LOCK, RX_LOCK_LOSS, RX_LOS and FIFO_DROP must "
                     "be 0 in every one" % (NAMES[role], ["0x%x" % value for _, value in causes]))

        # reads while the pair receive direction runs, the last after both lines
        inside = [(cycle, value) for cycle, value in register_reads(records, role, "gang_status")
                  if any(start <= cycle < stop for start, stop in running)]
        report.check(any(cycle > last_beat for cycle, _ in inside),
                     "%s: no GANG_STATUS read in the run after the last line beat in cycle %d" % (
                         NAMES[role], last_beat))
        for cycle, value in inside:
            report.check(value & (GANG_FORMED | GANG_RX_RUN | GANG_LOCKED | GANG_LEAD_VALID) ==
                         GANG_FORMED | GANG_RX_RUN,
                         "%s GANG_STATUS 0x%02x in cycle %d, expected FORMED and RX_RUN without "
                         "LOCKED and LEAD_VALID" % (NAMES[role], value, cycle))
        leads = register_reads(records, role, "gang_lead")
        report.check(bool(leads) and all(value == 0 for _, value in leads),
                     "%s GANG_LEAD reads %s without a position, 0 expected" % (
                         NAMES[role], [value for _, value in leads]))
        print("%s: %d GANG_STATUS reads while the pair receive direction runs" % (
            NAMES[role], len(inside)))


def check_recovery(report, options, pair, inputs, matched):
    role, (beat,) = options.impairment
    cycles = inputs[role][0]
    impairment = int(cycles[min(beat, len(cycles) - 1)])
    relocks = [lock["cycle"] for lock in pair.locks if lock["cycle"] > impairment]
    report.check(bool(relocks), "the pair does not lock again after the impairment on the %s "
                 "line in cycle %d" % (NAMES[role], impairment))
    limit = RECOVERY_FRAMES * rx.FRAME_BEATS + LATENCY_LIMIT + gang.LEAD_MAX
    for half in ROLES:
        pairs, out_cycle, out_user = matched[half]
        first_clean = next((int(out_cycle[index]) for item, index in pairs
                            if out_cycle[index] > impairment and not out_user[index] and
                            pair.locks[item.lock]["cycle"] > impairment), None)
        report.check(first_clean is not None and first_clean - impairment <= limit,
                     "%s: clean output resumed %s cycles after the impairment" % (
                         NAMES[half], None if first_clean is None else first_clean - impairment))
        between = [index for item, index in pairs
                   if impairment < out_cycle[index] < (first_clean or 1 << 62) and
                   pair.locks[item.lock]["cycle"] > impairment and not out_user[index]]
        report.check(not between, "%s: %d unflagged host beats before clean output" % (
            NAMES[half], len(between)))
        if relocks and first_clean is not None:
            print("%s: impairment on the %s line in cycle %d, pair relock after %.2f frames, "
                  "first unflagged host beat after %.2f frames" % (
                      NAMES[half], NAMES[role], impairment, (relocks[0] - impairment) /
                      rx.FRAME_BEATS, (first_clean - impairment) / rx.FRAME_BEATS))


def check_events(report, pair, runs, spans, outputs, expected):
    """An RX soft reset leaves both line TX running, and a TX soft reset
    leaves both host outputs running without a missing or flagged beat."""
    stops = [cycle for kind, cycle in runs if kind == "stop"]
    restarts = [cycle for kind, cycle in runs if kind == "start"][1:]
    inner = [(cycle, start) for cycle, start in zip(stops, restarts)]
    report.check(bool(inner), "no RX stop and restart while the pair runs")
    for stop, start in inner:
        report.check(any(first + 20 <= stop and start + 40 <= last for first, last in spans),
                     "line TX does not run from 20 cycles before the RX stop in cycle %d to 40 "
                     "cycles after the restart in cycle %d" % (stop, start))
    gaps = [(spans[n][1], spans[n + 1][0]) for n in range(len(spans) - 1)]
    report.check(bool(gaps), "no TX soft reset between two line TX segments")
    for stop, start in gaps:
        window = (stop - rx.FRAME_BEATS, start + rx.FRAME_BEATS)
        flushes = [cycle for cycle, kind, _ in pair.events
                   if kind == "flush" and window[0] <= cycle <= window[1]]
        report.check(not flushes, "the pair model flushes in cycles %s around the TX soft reset" %
                     flushes)
        for role in ROLES:
            out_cycle, out_user, out_data = outputs[role]
            inside = (out_cycle >= window[0]) & (out_cycle <= window[1])
            due = [beat for beat in expected[role] if window[0] + LATENCY_LIMIT <= beat.cycle and
                   beat.cycle + LATENCY_LIMIT <= window[1]]
            received = {bytes(np.packbits(out_data[index])) for index in np.flatnonzero(inside)}
            missing = sum(bytes(np.packbits(beat.data)) not in received for beat in due)
            report.check(inside.any() and not out_user[inside].any() and missing == 0,
                         "%s: around the TX soft reset from cycle %d to %d, %d host beats out, "
                         "%d flagged, %d of %d due missing" % (
                             NAMES[role], stop, start, int(inside.sum()),
                             int(out_user[inside].sum()), missing, len(due)))
            print("%s: TX stopped from cycle %d to %d, %d host beats out in cycles %d to %d, "
                  "%d flagged, %d missing" % (NAMES[role], stop, start, int(inside.sum()),
                                              window[0], window[1], int(out_user[inside].sum()),
                                              missing))


def check_loopback(report, pair, views, expected, outputs, stimuli, runs, records):
    """SD rises on the line with errors alone, with counts by line."""
    events_of = pair_events(pair, views, expected, outputs, stimuli, runs, records)
    seen = {}
    for role in ROLES:
        events = events_of[role]
        check_counters(report, role, events, records)
        path = write_view(records, role)
        seen[role] = rx_counters.check_alarms(report, views[role], expected[role], *outputs[role],
                                              [], path=path, events=events)
    if seen["p"] is not None and seen["s"] is not None:
        report.check(1 in seen["s"]["SD"], "SD never raised on the secondary")
        report.check(seen["p"]["SD"] == {0}, "SD raised on the primary, whose line is clean")
        print("SD read on the primary %s, on the secondary %s" % (
            sorted(seen["p"]["SD"]), sorted(seen["s"]["SD"])))


def check(options):
    report = yf_tx_check.Report()
    records = read_records() if os.path.exists("tb_results.txt") else []
    runs = rx_check.read_runs("rx_runs.txt")
    options.source = np.load("gang_source.npz") if os.path.exists("gang_source.npz") else None
    spans = []
    if options.mode in ("loopback", "events"):
        spans = check_tx(report, options, records)
        if options.mode == "loopback":
            options.source = None

    inputs = receive_inputs(options, runs)
    outputs = {role: rx_check.read_host_rx(suffixed("host_rx.hex", role)) for role in ROLES}
    end = max([int(cycles.max(initial=0)) for cycles, _ in inputs.values()] +
              [int(output[0].max(initial=0)) for output in outputs.values()] +
              [cycle for _, cycle in runs]) + 2
    stimuli = {role: rx_check.stimulus_from(*inputs[role], runs, end) for role in ROLES}
    pair = gang.PairModel().run(stimuli)
    for role in ROLES:
        framer = pair.framers[role]
        print("%s line: %d beats taken, %s, locks in cycles %s" % (
            NAMES[role], len(inputs[role][0]), framer.counts(),
            [lock["cycle"] for lock in framer.locks]))
    print("pair: locks %s, events %s" % (
        [(lock["cycle"], lock["lead"], lock["count"]) for lock in pair.locks],
        [(cycle, kind, cause) for cycle, kind, cause in pair.events][:12]))
    views, expected = gang.predict(pair, rx_check.run_ends(runs))

    if options.mode == "no_pair":
        check_no_pair(report, pair, outputs, records)
    elif options.mode == "unlocked":
        check_unlocked(report, pair, inputs, outputs, runs, records)
    else:
        report.check(bool(pair.locks), "the pair model never locks on the driven lines")
        for lock in pair.locks:
            report.check(abs(lock["lead"]) <= gang.LEAD_MAX, "pair lock in cycle %d with a lead "
                         "of %d beats" % (lock["cycle"], lock["lead"]))

    matched = {}
    for role in ROLES:
        print("%s: %d host RX beats, %d flagged, model %d complete, %d optional, %d flagged" % (
            NAMES[role], len(outputs[role][0]), int(outputs[role][1].sum()), len(expected[role]),
            sum(beat.optional for beat in expected[role]),
            sum(beat.flag for beat in expected[role])))
        pairs = scoreboard(report, options, pair, role, expected[role], outputs[role], runs)
        matched[role] = (pairs, outputs[role][0], outputs[role][1])
    check_registers(report, pair, records)

    if options.mode in ("counters", "unlocked"):
        events = pair_events(pair, views, expected, outputs, stimuli, runs, records)
        for role in ROLES:
            check_counters(report, role, events[role], records)
    elif options.mode == "latency":
        check_latency(report, options, pair, stimuli, matched)
    elif options.mode == "recovery":
        check_recovery(report, options, pair, inputs, matched)
    elif options.mode == "events":
        check_events(report, pair, runs, spans, outputs, expected)
    elif options.mode == "loopback":
        check_loopback(report, pair, views, expected, outputs, stimuli, runs, records)

    print("%d checks, %d failed" % (report.checks, report.failures))
    if report.checks == 0 or report.failures:
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


def build_parser():
    parser = argparse.ArgumentParser(description="Pair stimulus and host RX scoreboard.")
    sub = parser.add_subparsers(dest="command", required=True)

    gen = sub.add_parser("gen")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--frames", type=int, default=5)
    gen.add_argument("--beats", type=int, default=0)
    gen.add_argument("--esn0-p", type=float, help="Es/N0 of the primary's line, clean without")
    gen.add_argument("--esn0-s", type=float, help="Es/N0 of the secondary's line, clean without")
    gen.add_argument("--noisy-from", type=int, default=0, help="first TX frame with noise")
    gen.add_argument("--metric", default="exact", choices=["exact", "maxlog"])
    gen.add_argument("--faw-miss", type=line_option, nargs="*", default=[], metavar="LINE:FRAME",
                     help="TX frames of a line (p or s) whose FAW LLRs are zero")
    gen.add_argument("--burst", type=line_option, nargs="*", default=[],
                     metavar="LINE:FRAME:ROW:LENGTH",
                     help="wrong LLRs across the start of a frame row of one line")

    chk = sub.add_parser("check")
    chk.add_argument("--mode", required=True, choices=[
        "clean", "awgn", "counters", "latency", "no_pair", "unlocked", "recovery", "events",
        "loopback"])
    chk.add_argument("--impairment", type=line_option, metavar="LINE:BEAT",
                     help="line (p or s) and line beat of the impairment of a recovery test")
    chk.add_argument("--segments", type=int, default=1, help="transmit starts expected")
    return parser


def main():
    options = build_parser().parse_args()
    if options.command == "gen":
        return generate(options)
    return check(options)


if __name__ == "__main__":
    sys.exit(main())
