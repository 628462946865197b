#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : line stimulus and expected output of yf_rxfrm
# =============================================================================

import argparse
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from yf_model import rx, rx_mode, stc, tx  # noqa: E402

F = rx.FRAME_BEATS
S = stc.FRAME_BEATS
STC_FRAME_POSITIONS = S * rx.BEAT_W


# =============================================================================
# Staircase framer model
# =============================================================================
def stc_pad_mask():
    """Message bits of the inner codewords of a frame that hold the zero pad."""
    message = np.arange(stc.INNER_WORDS * stc.HAM_K).reshape(stc.INNER_WORDS, stc.HAM_K)
    mask = np.zeros((stc.INNER_WORDS, stc.HAM_N), dtype=bool)
    mask[:, :stc.HAM_K] = message >= stc.STAIRCASE_BITS
    return mask


class StcFramerModel(rx.FramerModel):
    """Framer of staircase frames: 2268 beats, FEC data from data bit 128,
    emitted as inner codewords in the beat that completes them, pad LLRs +15.
    With staircase False it is the braided model."""

    def __init__(self, config):
        super().__init__(config)
        self.staircase = True
        self.pilot_bits = tx.pilot_bits(S)[:, rx.PILOT_POSITIONS].astype(np.int8)
        self.pad = stc_pad_mask()

    def _lock(self, position, cycle, beat):
        super()._lock(position, cycle, beat)
        if self.staircase:
            self.expected = position + STC_FRAME_POSITIONS

    def _faw(self, q, cycle, line_beat):
        if not self.staircase:
            return super()._faw(q, cycle, line_beat)
        match = self.mismatch[q] <= self.config.faw_tolerance
        self.cursor = q + 1
        if self.locked and q == self.expected:
            self.expected += STC_FRAME_POSITIONS
            self.misses = 0 if match else self.misses + 1
            if self.misses >= self.loss_count:
                self._end_lock("faw", cycle, line_beat)
            return
        if self.candidate is not None and q == self.candidate_check:
            if not match:
                self.candidate = None
                return
            self.candidate_matches += 1
            if self.candidate_matches >= self.lock_count:
                if self.locked:
                    self._end_lock("replace", cycle, line_beat)
                self._lock(q, cycle, line_beat)
            else:
                self.candidate_check += STC_FRAME_POSITIONS
            return
        if match and self.candidate is None:
            if self.lock_count <= 1:
                if self.locked:
                    self._end_lock("replace", cycle, line_beat)
                self._lock(q, cycle, line_beat)
            else:
                self.candidate = q
                self.candidate_matches = 1
                self.candidate_check = q + STC_FRAME_POSITIONS

    def _frame_beat(self, cycle, line_beat):
        if not self.staircase:
            return super()._frame_beat(cycle, line_beat)
        start = self.grid
        index = self.frame_beat
        data = self.stream[start + tx.DATA_POSITIONS]
        if index == 0:
            self.fec = data[stc.FEC_START:]
            self.word = 0
        else:
            self.fec = np.concatenate([self.fec, data])
        complete = len(self.fec) // stc.HAM_N
        words = self.fec[:complete * stc.HAM_N].reshape(complete, stc.HAM_N).copy()
        self.fec = self.fec[complete * stc.HAM_N:]
        words[self.pad[self.word:self.word + complete]] = 15
        out = rx.OutBeat(cycle, int(index == 0), words, self.lock_id, index)
        out.word = self.word
        self.beats.append(out)
        self.word += complete

        pilots = self.stream[start + rx.PILOT_POSITIONS]
        expected = self.pilot_bits[index]
        bad = (pilots == 0) | ((pilots < 0) != (expected == 1))
        self.window_bad += int(bad.sum())
        self.window_beats += 1
        self.grid += rx.BEAT_W
        self.frame_beat = (index + 1) % S
        if self.window_bad >= self.config.pilot_threshold:
            self._end_lock("pilot", cycle, line_beat)
        elif self.window_beats >= self.config.pilot_window:
            self.window_beats = 0
            self.window_bad = 0


class StcModeFramerModel(rx_mode.ModeFramerModel, StcFramerModel):
    """Staircase framer in which every change of CTRL.MODE swaps the mode."""

    def _mode_change(self, cycle):
        super()._mode_change(cycle)
        self.staircase = not self.staircase


class StcLineStream(rx.LineStream):
    def frame_start(self, frame):
        return frame * STC_FRAME_POSITIONS - self.start


# =============================================================================
# Segments
# =============================================================================
def start_for(offset, skip_beats):
    """Stream start bit that puts frame starts at `offset` within a line beat."""
    return skip_beats * rx.BEAT_W + (-offset) % rx.BEAT_W


class Builder:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.run = []
        self.valid = []
        self.beat = []
        self.llr = []
        self.loop = []
        self.count = 0
        self.notes = []
        self.mode_changes = []

    def segment(self, stream, gap_percent=0, idle=None, beats=None, loop_bits=None, tail=40):
        llr = stream.beats()
        if beats is not None:
            llr = llr[:beats]
        run, valid, beat = rx.schedule(len(llr), self.rng, gap_percent=gap_percent,
                                       idle=idle, tail=tail)
        beat = np.where(beat >= 0, beat + self.count, -1)
        self.run.append(run)
        self.valid.append(valid)
        self.beat.append(beat)
        self.llr.append(llr)
        if loop_bits is not None:
            self.loop.append(loop_bits[:len(llr)])
        self.count += len(llr)

    def stimulus(self):
        loop = np.concatenate(self.loop) if self.loop else None
        return rx.Stimulus(np.concatenate(self.run), np.concatenate(self.valid),
                           np.concatenate(self.beat), np.concatenate(self.llr), loop)


def line(builder, frames):
    bits, _ = rx.tx_line_bits(frames, builder.rng)
    return bits


def stc_line(builder, frames):
    host = builder.rng.integers(0, 2, size=(frames * stc.FRAME_HOST_BEATS, rx.BEAT_W),
                                dtype=np.uint8)
    return stc.StcModel(frames).run(host)


# =============================================================================
# Cases
# =============================================================================
def case_lock_offsets(b, config):
    offsets = [0, int(b.rng.integers(1, 888)), 888, 889, int(b.rng.integers(890, 1024)), 1023]
    bits = line(b, 3)
    for offset in offsets:
        skip = int(b.rng.integers(100, 900))
        stream = rx.LineStream(bits, start_for(offset, skip), b.rng, esn0_db=14.0)
        b.segment(stream, beats=2 * F - skip + 120)
        b.notes.append("frame offset %d, first FAW after %d beats" % (offset, F - skip))


def case_lock_count(b, config, count):
    config.lock_count = count
    bits = line(b, 4)
    stream = rx.LineStream(bits, start_for(int(b.rng.integers(0, 1024)), 700), b.rng,
                           esn0_db=14.0)
    b.segment(stream, beats=(max(count, 1) + 1) * F - 700 + 200)


def case_faw_noise(b, config):
    config.faw_tolerance = int(b.rng.choice([4, 12, 30]))
    config.loss_count = 2
    tol = config.faw_tolerance
    bits = line(b, 9)
    stream = rx.LineStream(bits, start_for(int(b.rng.integers(0, 1024)), 1000), b.rng)
    # frames 1, 2 lock; 3 at the tolerance; 4 one over; 5 clean; 6, 7 over, loss
    # at 7; 8 and 9 over the tolerance by zeros only, so no relock
    stream.faw_errors(3, tol // 2, tol - tol // 2)
    stream.faw_errors(4, tol + 1, 0)
    stream.faw_errors(6, 0, tol + 1)
    stream.faw_errors(7, tol // 2 + 1, tol - tol // 2)
    stream.faw_errors(8, 0, tol + 1)
    b.segment(stream, beats=8 * F - 1000 + 300)
    b.notes.append("FAW tolerance %d" % tol)


def case_bit_slip(b, config, pilots_off):
    # With the pilot check on, the slip ends the lock through LOS after a few
    # beats. With a threshold out of reach, the new position replaces the lock.
    if pilots_off:
        config.pilot_threshold = 4095
    bits = line(b, 6)
    stream = rx.LineStream(bits, start_for(int(b.rng.integers(0, 1024)), 900), b.rng,
                           esn0_db=14.0)
    amount = int(b.rng.choice([-1, 1, -2, 3])) * int(b.rng.integers(1, 400))
    position = stream.frame_start(3) - 500 * rx.BEAT_W + int(b.rng.integers(0, 1024))
    stream.slip(position, amount)
    b.segment(stream, beats=5 * F - 900 + 300)
    b.notes.append("slip of %d LLRs at stream position %d" % (amount, position))


def case_outage(b, config, kind):
    bits = line(b, 6)
    stream = rx.LineStream(bits, start_for(int(b.rng.integers(0, 1024)), 900), b.rng,
                           esn0_db=14.0)
    outage_beat = 2 * F - 900 + int(b.rng.integers(300, 600))
    length = int(b.rng.integers(40, 200))
    idle = None
    if kind == "zero":
        stream.zero(outage_beat * rx.BEAT_W, length * rx.BEAT_W)
    elif kind == "random":
        stream.randomise(outage_beat * rx.BEAT_W, length * rx.BEAT_W)
    else:
        length = config.los_timeout + int(b.rng.integers(1, 100))
        idle = {outage_beat: length}
    b.segment(stream, beats=5 * F - 900 + 300, idle=idle)
    b.notes.append("%s outage of %d at line beat %d" % (kind, length, outage_beat))


def case_los_timeout(b, config):
    timeout = int(b.rng.integers(20, 60))
    config.los_timeout = timeout
    bits = line(b, 6)
    stream = rx.LineStream(bits, start_for(int(b.rng.integers(0, 1024)), 900), b.rng,
                           esn0_db=14.0)
    lock_beat = 2 * F - 900
    idle = {lock_beat + 200: timeout - 1, lock_beat + 400: timeout,
            lock_beat + 2 * F + 300: timeout + 7}
    b.segment(stream, beats=4 * F - 900 + 600, idle=idle)
    b.notes.append("LOS_TIMEOUT %d, idle runs %s" % (timeout, sorted(idle.items())))


def case_loopback(b, config):
    config.loopback = True
    bits = line(b, 4)
    start = start_for(int(b.rng.integers(0, 1024)), 600)
    stream = rx.LineStream(bits, start, b.rng)
    flat = bits.reshape(-1)[start:]
    count = len(flat) // rx.BEAT_W
    loop_bits = flat[:count * rx.BEAT_W].reshape(count, rx.BEAT_W)
    b.segment(stream, beats=3 * F - 600 + 300, loop_bits=loop_bits, gap_percent=5)


def case_gaps(b, config):
    bits = line(b, 4)
    stream = rx.LineStream(bits, start_for(int(b.rng.integers(0, 1024)), 800), b.rng,
                           esn0_db=13.5, metric="maxlog")
    b.segment(stream, beats=3 * F - 800 + 200, gap_percent=30)


# =============================================================================
# Staircase cases
# =============================================================================
def case_stc_lock(b, config):
    config.staircase = True
    bits = stc_line(b, 4)
    for offset in (int(b.rng.integers(0, 889)), int(b.rng.integers(889, 1024))):
        skip = int(b.rng.integers(100, 2000))
        stream = StcLineStream(bits, start_for(offset, skip), b.rng, esn0_db=14.0)
        b.segment(stream, beats=3 * S - skip + 120)
        b.notes.append("staircase frame offset %d, first FAW after %d beats" % (offset, S - skip))


def case_stc_loss(b, config):
    # frames 1, 2 lock; 3 one over the tolerance, 4 at it; 5, 6 over, loss at 6
    config.staircase = True
    config.loss_count = 2
    tol = config.faw_tolerance
    bits = stc_line(b, 8)
    stream = StcLineStream(bits, start_for(int(b.rng.integers(0, 1024)), 2000), b.rng,
                           esn0_db=14.0)
    stream.faw_errors(3, tol + 1, 0)
    stream.faw_errors(4, tol // 2, tol - tol // 2)
    stream.faw_errors(5, tol // 2 + 1, tol - tol // 2)
    stream.faw_errors(6, 0, tol + 1)
    b.segment(stream, beats=7 * S - 2000 + 300)


def case_stc_slip(b, config, pilots_off):
    config.staircase = True
    if pilots_off:
        config.pilot_threshold = 4095
    bits = stc_line(b, 5)
    stream = StcLineStream(bits, start_for(int(b.rng.integers(0, 1024)), 2000), b.rng,
                           esn0_db=14.0)
    amount = int(b.rng.choice([-1, 1, -2, 3])) * int(b.rng.integers(1, 400))
    position = stream.frame_start(3) - 900 * rx.BEAT_W + int(b.rng.integers(0, 1024))
    stream.slip(position, amount)
    b.segment(stream, beats=5 * S - 2000 + 200)
    b.notes.append("slip of %d LLRs at stream position %d" % (amount, position))


def case_stc_los(b, config):
    config.staircase = True
    timeout = int(b.rng.integers(20, 60))
    config.los_timeout = timeout
    bits = stc_line(b, 5)
    stream = StcLineStream(bits, start_for(int(b.rng.integers(0, 1024)), 2000), b.rng,
                           esn0_db=14.0)
    lock_beat = 2 * S - 2000
    outage = lock_beat + int(b.rng.integers(300, 600))
    stream.zero(outage * rx.BEAT_W, 100 * rx.BEAT_W)
    idle = {lock_beat + 200: timeout - 1, lock_beat + 2 * S + 300: timeout + 7}
    b.segment(stream, beats=5 * S - 2000 + 200, idle=idle)
    b.notes.append("LOS_TIMEOUT %d, idle runs %s, zero outage of 100 at line beat %d" % (
        timeout, sorted(idle.items()), outage))


def case_stc_gaps(b, config):
    config.staircase = True
    bits = stc_line(b, 4)
    stream = StcLineStream(bits, start_for(int(b.rng.integers(0, 1024)), 1500), b.rng,
                           esn0_db=13.5, metric="maxlog")
    b.segment(stream, beats=4 * S - 1500 + 100, gap_percent=30)


def case_stc_mode(b, config):
    # staircase lock, braided in mid frame, staircase again and a relock
    config.staircase = True
    bits = stc_line(b, 6)
    stream = StcLineStream(bits, start_for(int(b.rng.integers(0, 1024)), 2000), b.rng,
                           esn0_db=14.0)
    b.segment(stream, beats=6 * S - 2000 + 200)
    lead = 8
    first = lead + 3 * S - 2000 + int(b.rng.integers(100, 1500))
    b.mode_changes = [first, first + int(b.rng.integers(2, 300))]
    b.notes.append("CTRL.MODE changes in cycles %s" % b.mode_changes)


CASES = {
    "lock_offsets": case_lock_offsets,
    "lock_count1": lambda b, c: case_lock_count(b, c, 1),
    "lock_count0": lambda b, c: case_lock_count(b, c, 0),
    "lock_count3": lambda b, c: case_lock_count(b, c, 3),
    "faw_noise": case_faw_noise,
    "bit_slip": lambda b, c: case_bit_slip(b, c, False),
    "bit_slip_replace": lambda b, c: case_bit_slip(b, c, True),
    "outage_zero": lambda b, c: case_outage(b, c, "zero"),
    "outage_random": lambda b, c: case_outage(b, c, "random"),
    "outage_valid": lambda b, c: case_outage(b, c, "valid"),
    "los_timeout": case_los_timeout,
    "loopback": case_loopback,
    "gaps": case_gaps,
    "stc_lock": case_stc_lock,
    "stc_loss": case_stc_loss,
    "stc_slip": lambda b, c: case_stc_slip(b, c, False),
    "stc_slip_replace": lambda b, c: case_stc_slip(b, c, True),
    "stc_los": case_stc_los,
    "stc_gaps": case_stc_gaps,
    "stc_mode": case_stc_mode,
}


# =============================================================================
# Files
# =============================================================================
def write_files(out, config, stimulus, model, notes, mode_changes):
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "modes.txt", "w") as handle:
        for cycle in mode_changes:
            handle.write("%d\n" % cycle)
    with open(out / "config.txt", "w") as handle:
        handle.write("%d %d %d %d %d %d %d %d %d\n" % (
            config.lock_count, config.loss_count, config.faw_tolerance, config.pilot_window,
            config.pilot_threshold, config.los_timeout, int(config.loopback),
            len(stimulus.run), int(config.staircase)))

    source = stimulus.loop_bits if config.loopback else stimulus.llr
    words = rx.beat_words(source) if config.loopback else rx.llr_words(source)
    with open(out / "stim.hex", "w") as handle:
        for run, valid, beat in zip(stimulus.run, stimulus.valid, stimulus.beat):
            if valid:
                handle.write("%d 1 %s\n" % (run, words[beat]))
            else:
                handle.write("%d 0\n" % run)

    # Beats pending at a loss are judged by the testbench at o_flush, so only
    # the margin before a stop is written as optional.
    # A staircase beat carries the codewords it completes in slots 0 up, the
    # slots past them zero, and the index of the codeword in slot 0.
    if config.staircase:
        slots = np.zeros((len(model.beats), 8, stc.HAM_N), dtype=np.int8)
        for row, out_beat in enumerate(model.beats):
            slots[row, :len(out_beat.lanes)] = out_beat.lanes
        lanes = rx.llr_words(slots.reshape(len(model.beats), -1)) if model.beats else []
    else:
        lanes = rx.lane_words(np.stack([o.lanes for o in model.beats])) if model.beats else []
    with open(out / "expect_beats.hex", "w") as handle:
        for out_beat, word in zip(model.beats, lanes):
            optional = out_beat.optional and model.locks[out_beat.lock].get("end") == "stop"
            handle.write("%d %d %d %d " % (out_beat.cycle, int(optional), out_beat.first,
                                           out_beat.lock))
            if config.staircase:
                handle.write("%d %d " % (out_beat.word, len(out_beat.lanes)))
            handle.write("%s\n" % word)

    with open(out / "expect_events.txt", "w") as handle:
        for event in model.events:
            handle.write("%s %d %s\n" % (event.kind, event.cycle, event.cause or "-"))
            # o_lock_loss_event may or may not come with LOS, but the same for every LOS
            if event.kind == "los":
                handle.write("los_loss %d %s\n" % (event.cycle, event.cause))

    with open(out / "summary.txt", "w") as handle:
        for note in notes:
            handle.write(note + "\n")
        handle.write("cycles %d, beats %d, expected out beats %d (%d optional at a stop)\n" % (
            len(stimulus.run), len(stimulus.llr), len(model.beats),
            sum(o.optional and model.locks[o.lock].get("end") == "stop" for o in model.beats)))
        handle.write("events %s\n" % model.counts())
        for lock in model.locks:
            handle.write("lock at stream position %d (offset %d) decided in cycle %d, ended by "
                         "%s in cycle %s\n" % (lock["position"], lock["offset"], lock["cycle"],
                                               lock.get("end"), lock.get("end_cycle")))


def main():
    parser = argparse.ArgumentParser(description="Write yf_rxfrm stimulus and expectations.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, default=Path("."))
    options = parser.parse_args()

    config = rx.FramerConfig()
    config.staircase = False
    builder = Builder(options.seed * 1000 + sorted(CASES).index(options.case))
    CASES[options.case](builder, config)
    stimulus = builder.stimulus()
    if builder.mode_changes:
        model = StcModeFramerModel(config, builder.mode_changes).run(stimulus)
    elif config.staircase:
        model = StcFramerModel(config).run(stimulus)
    else:
        model = rx.FramerModel(config).run(stimulus)
    write_files(options.out, config, stimulus, model, builder.notes, builder.mode_changes)
    print(open(options.out / "summary.txt").read(), end="")
    if not model.locks:
        print("ERROR: the case never locks, so it checks nothing")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
