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
    from . import stc_rx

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
    model = stc_rx.ModeFramer(rx.FramerConfig(), changes, False)
    model.run(stimulus)
    frames = base.lock_frames(model, source["bits"])
    host_beats = source["host"]
    print("model: %s, locks in cycles %s (%s), TX frames %s" % (
        model.counts(), [lock["cycle"] for lock in model.locks], ", ".join(model.lock_modes),
        frames))

    # The test starts braided, so every even change goes to staircase.
    bounds = changes + [1 << 62]
    to_staircase = [(bounds[n], bounds[n + 1]) for n in range(0, len(changes), 2)]
    to_braided = [(bounds[n], bounds[n + 1]) for n in range(1, len(changes), 2)]

    # lock sequence of the model
    # The line stops before the receive direction, so a timeout LOS may follow.
    losses = [event for event in model.events if event.kind in ("loss", "los")]
    early = [event for event in losses if event.cycle <= int(stimulus_cycles.max(initial=0))]
    report.check(not early, "the model loses lock %d times on a clean line" % len(early))
    report.check(all(mode == "braided" for mode in model.lock_modes),
                 "the model locks in staircase mode on a braided line")
    for change, following in to_staircase:
        ended = [lock for lock in model.locks if lock.get("end_cycle") == change]
        report.check(len(ended) == 1 and ended[0].get("end") == "mode",
                     "the change to staircase in cycle %d ends no lock of the model" % change)
        inside = [lock["cycle"] for lock in model.locks if change < lock["cycle"] < following]
        report.check(not inside, "the model locks in cycles %s in staircase mode" % inside)
    for change, following in to_braided:
        report.check(not locked_at(model, change),
                     "the model is locked at the change to braided in cycle %d" % change)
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
    for change, following in to_staircase:
        kept = [beat for beat in expected if not beat.optional and
                model.locks[beat.lock].get("end_cycle") == change]
        delivered = sum(beat.order in received for beat in kept)
        print("change to staircase in cycle %d: %d of %d complete host beats of the old lock "
              "received" % (change, delivered, len(kept)))
        report.check(bool(kept), "no host beat of the lock ended in cycle %d" % change)
        report.check(delivered == len(kept), "%d complete host beats of the lock ended in cycle "
                     "%d not received" % (len(kept) - delivered, change))

        # Only the old lock may still deliver, and only its beats already
        # complete, which leave within the latency limit.
        stray = [int(out_cycle[index]) for beat, index in pairs
                 if change < out_cycle[index] <= following and
                 (model.locks[beat.lock]["cycle"] > change or beat.cycle >= change)]
        unmatched = set(range(len(out_cycle))) - {index for _, index in pairs}
        stray += [int(out_cycle[index]) for index in unmatched
                  if change < out_cycle[index] <= following]
        late = [int(out_cycle[index]) for _, index in pairs
                if change + base.LATENCY_LIMIT < out_cycle[index] <= following]
        report.check(not stray, "host beats in cycles %s in staircase mode are not complete "
                     "beats of the old lock" % stray[:5])
        report.check(not late, "host beats in cycles %s more than %d cycles into staircase "
                     "mode" % (late[:5], base.LATENCY_LIMIT))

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

    # relock and clean output after every change back to braided
    for change, _ in to_braided:
        relock = [lock["cycle"] for lock in model.locks if lock["cycle"] > change]
        clean = [int(out_cycle[index]) for beat, index in pairs
                 if model.locks[beat.lock]["cycle"] > change and not out_user[index]]
        report.check(bool(relock), "no relock after the change to braided in cycle %d" % change)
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
    report.check(len(counted) == len(to_staircase) + 1, "%d CNT_LOCK_LOSSES readings, expected "
                 "%d" % (len(counted), len(to_staircase) + 1))
    for when, value in counted:
        due = sum(event.cycle < when for event in losses)
        report.check(value == due, "CNT_LOCK_LOSSES reads %d in cycle %d, the model counts %d" % (
            value, when, due))
    report.check(len(readings.get("status", [])) >= 2 * len(changes),
                 "%d STATUS readings for %d mode changes" % (
                     len(readings.get("status", [])), len(changes)))
    for change, following in to_staircase:
        polls = [when for when, _ in readings.get("status", []) if change < when < following]
        report.check(polls and polls[-1] - change >= 2 * stc_rx.FRAME_BEATS,
                     "STATUS polled up to %s cycles into staircase mode, two staircase frames "
                     "are %d" % (polls[-1] - change if polls else None, 2 * stc_rx.FRAME_BEATS))
    reads = [when for when, _ in readings.get("int_status", [])]
    for change, following in to_staircase:
        report.check(any(change < when < following for when in reads),
                     "INT_STATUS not read in staircase mode after cycle %d" % change)

    print("%d checks, %d failed" % (report.checks, report.failures))
    return 0 if report.failures == 0 and report.checks > 0 else 1
