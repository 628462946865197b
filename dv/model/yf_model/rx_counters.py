# =============================================================================
# rx_counters.py : expected receive counters and interrupt causes
# =============================================================================

import itertools

import numpy as np

from . import rx

COUNTER_NAMES = ("CNT_CORRECTED_ONES", "CNT_CORRECTED_ZEROS", "CNT_UNCORRECTABLE",
                 "CNT_FAILED_BEATS", "CNT_RX_FRAMES", "CNT_LOCK_LOSSES", "CNT_FIFO_DROPS",
                 "CNT_TX_UNDERRUNS")
ONES, ZEROS, UNCORRECTABLE, FAILED_BEATS, RX_FRAMES, LOCK_LOSSES, FIFO_DROPS, TX_UNDERRUNS = \
    range(8)

INT_TX_UNDERRUN = 1 << 0
INT_RX_LOCK = 1 << 1
INT_RX_LOCK_LOSS = 1 << 2
INT_RX_LOS = 1 << 3
INT_FIFO_DROP = 1 << 4

# A failed beat reaches the counter in the cycle after the host takes it
# (interface section 7.6), so its place against a snapshot is exact.
FAILED_DELAY = 1

# A snapshot or a cause read splits the events by cycle. The model gives the
# cycle of the line beat that decides an event, and the design counts it a
# pipeline delay later, so the split is only decided when no model event lies
# in the window below. Host transfers are seen at the port and need none.
QUIET_BEFORE = 100
QUIET_AFTER = 16

# The host beat prediction leaves a beat optional when its last row is read
# in the last frame beat of a lock, in case the flush follows within a few
# cycles. A flush this many cycles later can no longer stop it.
FLUSH_MARGIN = 64


# =============================================================================
# Framer with frame start events
# =============================================================================
class CountingFramer(rx.FramerModel):
    """Framer model that also records the frame starts of CNT_RX_FRAMES.

    The frame start that completes a lock counts, and so does every expected
    frame start checked while locked that leaves the lock in place, a miss
    below ALIGN.LOSS_COUNT included.
    """

    def __init__(self, config):
        super().__init__(config)
        self.frame_starts = []
        self.kept_misses = []

    def _lock(self, position, cycle, beat):
        super()._lock(position, cycle, beat)
        self.frame_starts.append(cycle)

    def _faw(self, q, cycle, line_beat):
        checked = self.locked and q == self.expected
        locks = len(self.locks)
        super()._faw(q, cycle, line_beat)
        if checked and self.locked and len(self.locks) == locks:
            self.frame_starts.append(cycle)
            if self.misses:
                self.kept_misses.append(cycle)


# =============================================================================
# Events of the run
# =============================================================================
class Events:
    """Every counted event of a run with the cycle that decides it.

    Row counts belong to the frame beat that carries the egress read of the
    row pair. A row pair read in a frame beat that the framer may drop at a
    loss (rx.LOSS_MARGIN) is uncertain. So is a host beat left out whose last
    row is uncertain or read shortly before a flush, because it may never
    have completed.
    """

    def __init__(self, model, expected, out_cycle, out_user, out_data):
        self.model = model
        self.rows = []          # (cycle, ones, zeros, uncorrectable, lock, certain)
        for handover in model.handovers:
            beat = model.beats[handover.beat]
            self.rows.append((beat.cycle, handover.ones, handover.zeros,
                              handover.uncorrectable, beat.lock, not beat.optional))
        self.frames = list(model.frame_starts)
        self.losses = [e.cycle for e in model.events if e.kind in ("loss", "los")]
        self.los = [e.cycle for e in model.events if e.kind == "los"]
        self.locks = [lock["cycle"] for lock in model.locks]
        self.framer_optional = {(beat.lock, beat.cycle): beat.optional for beat in model.beats}
        self.failed = []        # (cycle, certain) of flagged host transfers
        self.drops = []         # (cycle, certain) of host beats dropped at the FIFO
        self.unmatched = self._deliveries(expected, out_cycle, out_user, out_data)

    def _certain(self, beat):
        """A predicted host beat that the design must complete."""
        if not beat.optional:
            return True
        if self.framer_optional.get((beat.lock, beat.cycle), True):
            return False
        end = self.model.locks[beat.lock].get("end_cycle")
        return end is not None and end - beat.cycle > FLUSH_MARGIN

    def _deliveries(self, expected, out_cycle, out_user, out_data):
        """Pair the received beats with the predicted ones in order.

        A predicted beat left out before a received one was dropped, unless
        it may never have completed. The first received beat after a certain
        drop is flagged whatever its rows.
        """
        next_beat = 0
        for index in range(len(out_data)):
            start = next_beat
            while next_beat < len(expected) and \
                    not np.array_equal(out_data[index], expected[next_beat].data):
                next_beat += 1
            if next_beat >= len(expected):
                return len(out_data) - index
            skipped = expected[start:next_beat]
            for beat in skipped:
                self.drops.append((beat.cycle, self._certain(beat)))
            after_drop = any(self._certain(beat) for beat in skipped)
            maybe_after_drop = bool(skipped)
            flag = expected[next_beat].flag or after_drop
            if flag or maybe_after_drop:
                self.failed.append((int(out_cycle[index]), bool(flag)))
            next_beat += 1
        for beat in expected[next_beat:]:
            self.drops.append((beat.cycle, self._certain(beat)))
        return 0

    # -------------------------------------------------------------------------
    # Counts in a window of cycles
    # -------------------------------------------------------------------------
    def counts(self, since, until):
        """Allowed values of the eight counters for events in [since, until).

        Returns one list of allowed values per counter. The three row counts
        are returned jointly as a list of (ones, zeros, uncorrectable).
        """
        def inside(cycle):
            return since <= cycle < until

        certain = np.zeros(3, dtype=np.int64)
        uncertain = {}
        for cycle, ones, zeros, uncorrectable, lock, sure in self.rows:
            if not inside(cycle):
                continue
            if sure:
                certain += (ones, zeros, uncorrectable)
            else:
                uncertain.setdefault(lock, []).append((ones, zeros, uncorrectable))

        # a dropped frame beat drops every later one of its lock, so only
        # prefixes of the uncertain rows of a lock can be counted
        choices = []
        for rows in uncertain.values():
            prefix = [np.zeros(3, dtype=np.int64)]
            for row in rows:
                prefix.append(prefix[-1] + row)
            choices.append(prefix)
        rows = sorted({tuple(int(v) for v in certain + sum(pick, np.zeros(3, dtype=np.int64)))
                       for pick in itertools.product(*choices)})

        def span(items, delay=0):
            low = sum(1 for cycle, sure in items if sure and inside(cycle + delay))
            high = sum(1 for cycle, _ in items if inside(cycle + delay))
            return list(range(low, high + 1))

        return dict(rows=rows,
                    failed=span(self.failed, FAILED_DELAY),
                    frames=[sum(1 for c in self.frames if inside(c))],
                    losses=[sum(1 for c in self.losses if inside(c))],
                    drops=span(self.drops),
                    underruns=[0])

    def causes(self, since, until):
        """Allowed INT_STATUS values for the events in [since, until)."""
        def any_in(cycles):
            return any(since <= cycle < until for cycle in cycles)

        fixed = 0
        fixed |= INT_RX_LOCK if any_in(self.locks) else 0
        fixed |= INT_RX_LOCK_LOSS if any_in(self.losses) else 0
        fixed |= INT_RX_LOS if any_in(self.los) else 0
        drops = [cycle for cycle, sure in self.drops if sure]
        maybe = [cycle for cycle, _ in self.drops]
        if any_in(drops):
            return [fixed | INT_FIFO_DROP]
        if any_in(maybe):
            return [fixed, fixed | INT_FIFO_DROP]
        return [fixed]

    def near(self, cycle):
        """Model events too close to a split at `cycle` to place it."""
        close = []

        def test(name, cycles, before, after):
            for event in cycles:
                if cycle - before <= event < cycle + after:
                    close.append("%s in cycle %d" % (name, event))

        test("row hand-over", [row[0] for row in self.rows], QUIET_BEFORE, QUIET_AFTER)
        test("frame start", self.frames, QUIET_BEFORE, QUIET_AFTER)
        test("loss of lock", self.losses, QUIET_BEFORE, QUIET_AFTER)
        test("lock", self.locks, QUIET_BEFORE, QUIET_AFTER)
        test("FIFO drop", [c for c, _ in self.drops], QUIET_BEFORE, QUIET_AFTER)
        return close


# =============================================================================
# Testbench log
# =============================================================================
def read_results(path):
    """Snapshots, cause reads and cause clears logged by the testbench."""
    snapshots, reads, clears = [], [], []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "counters":
                snapshots.append(dict(label=words[1], cycle=int(words[2]),
                                      clear=bool(int(words[3])),
                                      values=[int(v) for v in words[4:12]]))
            elif words[0] == "interrupts":
                reads.append(dict(label=words[1], cycle=int(words[2]), status=int(words[3]),
                                  irq=int(words[4])))
            elif words[0] == "int_clear":
                clears.append(int(words[1]))
            elif words[0] == "irq_rise":
                reads.append(dict(label="rise", cycle=int(words[1]), status=None, irq=1))
    return snapshots, reads, clears


# =============================================================================
# Post-check
# =============================================================================
def check(report, model, expected, out_cycle, out_user, out_data, path="tb_results.txt"):
    """Compare every logged snapshot and cause read with the model."""
    events = Events(model, expected, out_cycle, out_user, out_data)
    report.check(events.unmatched == 0, "%d host beats received match no predicted beat, so "
                 "the counts of the host output are undecided" % events.unmatched)
    snapshots, reads, clears = read_results(path)
    report.check(len(snapshots) >= 2 and any(s["clear"] for s in snapshots[:-1]),
                 "the testbench logged %d counter snapshots, at least one with clear before the "
                 "last is needed" % len(snapshots))

    report.check(any(read["status"] is not None for read in reads) and
                 any(read["status"] is None for read in reads),
                 "the testbench logged no INT_STATUS read or no rise of o_irq")

    since = 0
    for snapshot in snapshots:
        cycle = snapshot["cycle"]
        close = events.near(cycle)
        report.check(not close, "snapshot %s in cycle %d is too close to %s" % (
            snapshot["label"], cycle, ", ".join(close[:3])))
        allowed = events.counts(since, cycle)
        seen = snapshot["values"]
        print("snapshot %s, cycles %d to %d: read %s" % (
            snapshot["label"], since, cycle, " ".join(str(v) for v in seen)))
        print("  model: rows %s, failed %s, frames %s, losses %s, drops %s" % (
            allowed["rows"], short(allowed["failed"]), allowed["frames"], allowed["losses"],
            short(allowed["drops"])))
        report.check(tuple(seen[ONES:UNCORRECTABLE + 1]) in allowed["rows"],
                     "snapshot %s: corrected ones, zeros and uncorrectable %s, model %s" % (
                         snapshot["label"], seen[ONES:UNCORRECTABLE + 1], allowed["rows"]))
        for number, key in ((FAILED_BEATS, "failed"), (RX_FRAMES, "frames"),
                            (LOCK_LOSSES, "losses"), (FIFO_DROPS, "drops"),
                            (TX_UNDERRUNS, "underruns")):
            report.check(seen[number] in allowed[key], "snapshot %s: %s reads %d, model %s" % (
                snapshot["label"], COUNTER_NAMES[number], seen[number], short(allowed[key])))
        if snapshot["clear"]:
            since = cycle

    for read in reads:
        if read["status"] is None:
            first = min(events.locks + events.losses + [c for c, _ in events.drops],
                        default=None)
            report.check(first is not None and read["cycle"] > first,
                         "o_irq rose in cycle %d, before the first cause event of the model "
                         "(cycle %s)" % (read["cycle"], first))
            continue
        since = max([c for c in clears if c < read["cycle"]], default=0)
        close = events.near(read["cycle"])
        report.check(not close, "INT_STATUS read %s in cycle %d is too close to %s" % (
            read["label"], read["cycle"], ", ".join(close[:3])))
        allowed = events.causes(since, read["cycle"])
        print("INT_STATUS %s in cycle %d: read 0x%02x, o_irq %d, model %s" % (
            read["label"], read["cycle"], read["status"], read["irq"],
            ["0x%02x" % value for value in allowed]))
        report.check(read["status"] in allowed, "INT_STATUS %s reads 0x%02x, model %s" % (
            read["label"], read["status"], ["0x%02x" % value for value in allowed]))
        report.check(read["irq"] == int(read["status"] != 0),
                     "o_irq %d with INT_STATUS 0x%02x and every cause enabled" % (
                         read["irq"], read["status"]))

    check_directed(report, model, events, snapshots, path)

    totals = events.counts(0, 1 << 62)
    moved = [COUNTER_NAMES[n] for n, value in enumerate(
        list(totals["rows"][0]) + [totals["failed"][0], totals["frames"][0],
                                   totals["losses"][0], totals["drops"][0]]) if value == 0]
    report.check(not moved, "the stimulus leaves %s at zero in the model" % ", ".join(moved))


def check_directed(report, model, events, snapshots, path):
    """The stimulus reaches a kept FAW miss, a loss of lock with the line
    running, and a failed beat counted in the cycle of a snapshot."""
    takes, rows_after_flush = [], None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == "snapshot_take":
                takes.append(int(words[1]))
            elif words and words[0] == "rows_after_flush":
                rows_after_flush = int(words[1])
    faw_losses = [e.cycle for e in model.events if e.kind == "loss" and e.cause == "faw"]
    print("directed cases: FAW misses that keep the lock in cycles %s, losses by FAW misses in "
          "cycles %s, %s row counts in the 128 cycles after a flush, beats taken in the setup "
          "phase of a snapshot in cycles %s" % (model.kept_misses, faw_losses, rows_after_flush,
                                                takes))
    report.check(bool(model.kept_misses), "no FAW miss that keeps the lock in the model")
    report.check(bool(faw_losses), "no loss of lock by FAW misses in the model")
    report.check(rows_after_flush is not None and rows_after_flush > 0,
                 "no row count reached the registers in the 128 cycles after a flush")
    report.check(bool(takes), "the testbench logged no beat taken in the setup phase of a snapshot")
    for take in takes:
        snapshot = [s for s in snapshots if s["cycle"] == take + 1]
        flagged = [cycle for cycle, sure in events.failed if cycle == take and sure]
        report.check(bool(snapshot) and bool(flagged),
                     "the beat taken in cycle %d is not a certain failed beat in the setup "
                     "phase of a logged snapshot" % take)


def short(values):
    return values if len(values) == 1 else "%d to %d" % (values[0], values[-1])


# =============================================================================
# Signal degrade and signal fail
# =============================================================================
# An event modelled in cycle m reaches the register block between m - EARLY
# and m + LATE, the windows of the snapshot check above.
EARLY = QUIET_AFTER
LATE = QUIET_BEFORE

# STATUS shows the decision of an interval from this many cycles after its
# last cycle.
DECISION_DELAY = 2

INT_SD = 1 << 5
INT_SF = 1 << 6
STATUS_SD = 1 << 8
STATUS_SF = 1 << 9


class Alarms:
    """Allowed SD and SF states after every interval of a run.

    Every count of an interval is a range, because an event close to an end
    of the interval may fall on either side of it. A state that the range
    leaves open is carried as a set of both values.
    """

    def __init__(self, events, interval, sd_set, sd_clear, sf_set):
        self.events = events
        self.interval = interval if interval else 1 << 24
        self.sd_set = sd_set
        self.sd_clear = sd_clear
        self.sf_set = sf_set
        model = events.model
        self.locked = [(lock["cycle"], lock.get("end_cycle", 1 << 62)) for lock in model.locks]
        self.los = events.los

    def _range(self, items, start, end):
        """(certain, possible) sums of (cycle, value, sure) items in [start, end]."""
        low = high = 0
        for cycle, value, sure in items:
            if start + EARLY <= cycle <= end - LATE and sure:
                low += value
            if start - LATE <= cycle <= end + EARLY:
                high += value
        return low, high

    def _unlocked(self, start, end):
        """(certain, possible) unlocked time in [start, end]."""
        maybe_locked = [(a - EARLY, b + LATE) for a, b in self.locked]
        sure_locked = [(a + LATE, b - EARLY) for a, b in self.locked]

        def covered(spans):
            cursor = start
            for a, b in sorted(spans):
                if a > cursor:
                    break
                cursor = max(cursor, b + 1)
            return cursor > end
        return not covered(maybe_locked), not covered(sure_locked)

    def decide(self, start, end, sd_states):
        rows = [(cycle, ones + zeros, sure) for cycle, ones, zeros, _, _, sure in self.events.rows]
        failed = [(cycle, 1, sure) for cycle, sure in self.events.failed]
        los = [(cycle, 1, True) for cycle in self.los]
        c_low, c_high = self._range(rows, start, end)
        f_low, f_high = self._range(failed, start, end)
        l_low, l_high = self._range(los, start, end)
        u_sure, u_maybe = self._unlocked(start, end)

        sf_states = set()
        if f_low > self.sf_set or u_sure or l_low:
            sf_states.add(1)
        elif f_high > self.sf_set or u_maybe or l_high:
            sf_states.update((0, 1))
        else:
            sf_states.add(0)

        points = {c_low, c_high}
        points.update(v for v in (self.sd_clear, self.sd_clear + 1, self.sd_set, self.sd_set + 1)
                      if c_low <= v <= c_high)
        next_sd = set()
        for sd in sd_states:
            if 1 in sf_states:
                next_sd.add(sd)
            if 0 in sf_states:
                for count in points:
                    if count > self.sd_set:
                        next_sd.add(1)
                    elif count <= self.sd_clear:
                        next_sd.add(0)
                    else:
                        next_sd.add(sd)
        return sf_states, next_sd, (c_low, c_high, f_low, f_high, u_sure, u_maybe, l_low, l_high)

    def run(self, first, last, sd_states=None):
        """Decisions of the intervals from cycle `first` that end before `last`.

        Returns a list of (end cycle, SD states, SF states, counts).
        """
        sd_states = {0} if sd_states is None else sd_states
        result = []
        start = first
        while start + self.interval - 1 < last:
            end = start + self.interval - 1
            sf_states, sd_states, counts = self.decide(start, end, sd_states)
            result.append((end, set(sd_states), sf_states, counts))
            start = end + 1
        return result


def read_alarm_log(path):
    """Interval starts with their thresholds, and STATUS polls, logged by the testbench."""
    setups, polls = [], []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "alarm_setup":
                setups.append(dict(start=int(words[1]), interval=int(words[2]),
                                   sd_set=int(words[3]), sd_clear=int(words[4]),
                                   sf_set=int(words[5])))
            elif words[0] == "alarm_poll":
                polls.append(dict(label=words[1], cycle=int(words[2]), status=int(words[3]),
                                  causes=int(words[4]), irq=int(words[5])))
    return setups, polls


def check_alarms(report, model, expected, out_cycle, out_user, out_data, exercised,
                 path="tb_results.txt", events=None):
    """Compare every logged STATUS poll with the allowed alarm states.

    Each alarm named in `exercised` must have been seen both raised and
    cleared. Returns the SD and SF values read.
    """
    if events is None:
        events = Events(model, expected, out_cycle, out_user, out_data)
    setups, polls = read_alarm_log(path)
    if not report.check(bool(setups) and len(polls) > 0,
                        "the testbench logged no alarm setup or no STATUS poll"):
        return None

    # An interval write ends the running interval without a decision, and
    # the alarms keep their state into the next one.
    last = max(p["cycle"] for p in polls) + 1
    decisions = []
    sd_states = {0}
    for number, setup in enumerate(setups):
        end = setups[number + 1]["start"] - 1 if number + 1 < len(setups) else last
        alarms = Alarms(events, setup["interval"], setup["sd_set"], setup["sd_clear"],
                        setup["sf_set"])
        part = alarms.run(setup["start"], end, set(sd_states))
        decisions.extend(part)
        if part:
            sd_states = part[-1][1]
    seen = {"SD": set(), "SF": set()}
    previous = 0
    for poll in polls:
        done = [d for d in decisions if d[0] + DECISION_DELAY <= poll["cycle"]]
        sd_states, sf_states = (done[-1][1], done[-1][2]) if done else ({0}, {0})
        counts = done[-1][3] if done else None
        sd = int(bool(poll["status"] & STATUS_SD))
        sf = int(bool(poll["status"] & STATUS_SF))
        seen["SD"].add(sd)
        seen["SF"].add(sf)
        print("alarm poll %s in cycle %d after %d intervals: SD %d SF %d, model SD %s SF %s, "
              "counts %s" % (poll["label"], poll["cycle"], len(done), sd, sf, sorted(sd_states),
                             sorted(sf_states), counts))
        report.check(sd in sd_states and sf in sf_states,
                     "poll %s in cycle %d: SD %d SF %d, model SD %s SF %s" % (
                         poll["label"], poll["cycle"], sd, sf, sorted(sd_states),
                         sorted(sf_states)))
        changed = (INT_SD if (sd != previous & 1) else 0) | \
            (INT_SF if (sf != (previous >> 1) & 1) else 0)
        report.check(poll["causes"] & (INT_SD | INT_SF) == changed,
                     "poll %s: INT_STATUS SD and SF 0x%02x, the alarms changed 0x%02x since the "
                     "last poll" % (poll["label"], poll["causes"] & (INT_SD | INT_SF), changed))
        report.check(poll["irq"] == int(changed != 0),
                     "poll %s: o_irq %d with SD and SF causes 0x%02x enabled" % (
                         poll["label"], poll["irq"], changed))
        previous = sd | sf << 1
    for name in exercised:
        report.check(seen[name] == {0, 1}, "%s was never both raised and cleared" % name)
    return seen
