# =============================================================================
# rx_mode.py : receive scoreboard for CTRL.MODE changes
# =============================================================================

import numpy as np

from . import rx, tx
from . import rx_check as base

INT_RX_LOCK = 1 << 1
INT_RX_LOCK_LOSS = 1 << 2
INT_RX_LOS = 1 << 3
STATUS_RX_LOCKED = 1 << 4

# A mode change restarts the framer at once, so the frame beats of the line
# beats in its pipeline are lost (interface section 9.4).
MODE_MARGIN = 11


# =============================================================================
# Framer model with mode changes
# =============================================================================
class ModeFramerModel(rx.FramerModel):
    """Framer model in which a change of CTRL.MODE ends the lock.

    The change flushes like a loss of lock but raises no loss event, and it
    drops the candidate (interface section 9.2). The search goes on over the
    same stream after the line beats of the change cycle and the next. A
    change takes effect before the line beat of its own cycle.
    """

    def __init__(self, config, changes):
        super().__init__(config)
        self.changes = sorted(changes)
        self.applied = 0

    def _mode_change(self, cycle):
        self.events.append(rx.Event("flush", cycle, "mode"))
        self.candidate = None
        if not self.locked:
            return
        self.locked = False
        self.locks[self.lock_id].update(end="mode", end_cycle=cycle)
        for out in reversed(self.beats):
            if out.lock != self.lock_id or out.cycle <= cycle - MODE_MARGIN:
                break
            out.optional = True

    def _line_beat(self, line_beat, cycle):
        while self.applied < len(self.changes) and self.changes[self.applied] <= cycle:
            self._mode_change(self.changes[self.applied])
            self.applied += 1

        # the line beats of the change cycle and the next are not searched
        if self.applied and cycle <= self.changes[self.applied - 1] + 1:
            self.cursor = max(self.cursor, rx.BEAT_W * (line_beat + 1))
            return
        super()._line_beat(line_beat, cycle)


# =============================================================================
# Testbench readings
# =============================================================================
def read_results(path):
    readings = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] in ("status", "int_status", "int_clear", "lock_losses"):
                readings.setdefault(words[0], []).append([int(word, 0) for word in words[1:]])
    return readings


def locked_at(model, cycle):
    return any(lock["cycle"] < cycle < lock.get("end_cycle", 1 << 62) for lock in model.locks)


# =============================================================================
# Check
# =============================================================================
def check(options):
    report = base.Report()
    source = np.load("rx_source.npz")
    runs = base.read_runs("rx_runs.txt")
    changes = [cycle for kind, cycle in runs if kind == "mode"]
    runs = [(kind, cycle) for kind, cycle in runs if kind != "mode"]
    out_cycle, out_user, out_data = base.read_host_rx("host_rx.hex")
    stimulus_cycles, beats = base.read_line_log("line_rx.log")
    print("%d host RX beats, %d flagged, mode changes in cycles %s" % (
        len(out_cycle), int(out_user.sum()), changes))
    report.check(len(changes) >= 2, "%d mode changes logged, the test makes two" % len(changes))

    end = int(max(stimulus_cycles.max(initial=0), out_cycle.max(initial=0),
                  max(c for _, c in runs))) + 2
    stimulus = base.stimulus_from(stimulus_cycles, beats, runs, end)
    model = ModeFramerModel(rx.FramerConfig(), changes).run(stimulus)
    frames = base.lock_frames(model, source["bits"])
    host_beats = source["host"]
    print("model: %s, locks in cycles %s, TX frames %s" % (
        model.counts(), [lock["cycle"] for lock in model.locks], frames))

    # lock sequence of the model
    # The line stops before the receive direction, so a timeout LOS may follow.
    losses = [event for event in model.events if event.kind in ("loss", "los")]
    early = [event for event in losses if event.cycle <= int(stimulus_cycles.max(initial=0))]
    report.check(not early, "the model loses lock %d times on a clean line" % len(early))
    report.check(len(model.locks) == len(changes) + 1, "%d locks for %d mode changes" % (
        len(model.locks), len(changes)))
    for index, change in enumerate(changes):
        ended = [lock for lock in model.locks if lock.get("end") == "mode"]
        report.check(index < len(ended) and ended[index]["end_cycle"] == change,
                     "the mode change in cycle %d ends no lock of the model" % change)
    for index, frame in enumerate(frames):
        report.check(frame is not None, "lock %d: no TX frame matches its first frame" % index)

    # host beats in order against the window model
    expected = base.predict(model, base.run_ends(runs))
    print("window model: %d host beats complete, %d optional, %d flagged" % (
        len(expected), sum(beat.optional for beat in expected),
        sum(beat.flag for beat in expected)))
    unknown = base.mark_lost_at_end(expected, out_data, out_cycle)
    pairs, skipped = base.match_in_order(report, expected, out_data,
                                         lambda beat: beat.optional or beat.lost)
    base.check_lost_at_end(report, pairs, skipped, unknown)
    base.check_stopped_output(report, runs, out_cycle)
    received = {beat.order for beat, _ in pairs}
    for change in changes:
        kept = [beat for beat in expected if beat.cycle < change - rx.LOSS_MARGIN and
                model.locks[beat.lock].get("end_cycle") == change]
        delivered = sum(beat.order in received for beat in kept)
        print("mode change in cycle %d: %d of %d complete host beats of the old lock received" % (
            change, delivered, len(kept)))
        report.check(bool(kept), "no host beat of the lock ended in cycle %d" % change)

    # data, flags and transmitter order
    history = rx.history_flags()
    sent_order = []
    for beat, index in pairs:
        where = base.check_beat(report, beat, index, out_cycle, out_data, out_user)
        if beat.frame == 0 and history[beat.position]:
            report.check(out_user[index] == 1, "%s: holds rows R0 to R0+20 and is not flagged" %
                         where)
        frame = frames[beat.lock]
        if frame is None:
            continue
        sent = (frame + beat.frame) * tx.FRAME_HOST_BEATS + beat.position
        sent_order.append(sent)
        if sent < len(host_beats) and not out_user[index]:
            wrong = int((out_data[index] != host_beats[sent]).sum())
            report.check(wrong == 0, "%s: %d wrong bits without tuser on an error-free line" % (
                where, wrong))
    steps = np.diff(np.array(sent_order, dtype=np.int64))
    report.check(bool(np.all(steps > 0)), "host beats repeat or go back in the transmitted order "
                 "%d times" % int((steps <= 0).sum()))
    print("%d beats compared with the model" % len(pairs))

    # relock and clean output after every change
    for change in changes:
        relock = [lock["cycle"] for lock in model.locks if lock["cycle"] > change]
        clean = [int(out_cycle[index]) for beat, index in pairs
                 if model.locks[beat.lock]["cycle"] > change and not out_user[index]]
        report.check(bool(relock), "no relock after the mode change in cycle %d" % change)
        limit = base.RECOVERY_FRAMES * rx.FRAME_BEATS + base.LATENCY_LIMIT
        report.check(bool(clean) and clean[0] - change <= limit,
                     "clean output %s cycles after the mode change in cycle %d" % (
                         clean[0] - change if clean else None, change))
        if relock and clean:
            print("mode change in cycle %d: relock after %.2f frames, first unflagged host beat "
                  "after %.2f frames" % (change, (relock[0] - change) / rx.FRAME_BEATS,
                                         (clean[0] - change) / rx.FRAME_BEATS))

    # registers read by the testbench
    readings = read_results("tb_results.txt")
    for when, value in readings.get("status", []):
        locked = locked_at(model, when)
        report.check(bool(value & STATUS_RX_LOCKED) == locked,
                     "STATUS 0x%x read in cycle %d, the model is %slocked" % (
                         value, when, "" if locked else "un"))
    clears = [when for when, in readings.get("int_clear", [])]
    for when, value in readings.get("int_status", []):
        since = max([c for c in clears if c < when], default=0)
        locks = any(since < lock["cycle"] < when for lock in model.locks)
        lost = any(since <= event.cycle < when for event in losses)
        report.check(bool(value & INT_RX_LOCK) == locks,
                     "INT_STATUS 0x%x in cycle %d, model lock since cycle %d: %s" % (
                         value, when, since, locks))
        report.check(bool(value & (INT_RX_LOCK_LOSS | INT_RX_LOS)) == lost,
                     "INT_STATUS 0x%x in cycle %d, model loss of lock since cycle %d: %s" % (
                         value, when, since, lost))
    counted = readings.get("lock_losses", [])
    report.check(len(counted) == 1, "%d CNT_LOCK_LOSSES readings, expected 1" % len(counted))
    for when, value in counted:
        due = sum(event.cycle < when for event in losses)
        report.check(value == due, "CNT_LOCK_LOSSES reads %d in cycle %d, the model counts %d" % (
            value, when, due))
    report.check(len(readings.get("status", [])) >= 2 * len(changes),
                 "%d STATUS readings for %d mode changes" % (
                     len(readings.get("status", [])), len(changes)))

    print("%d checks, %d failed" % (report.checks, report.failures))
    return 0 if report.failures == 0 and report.checks > 0 else 1
