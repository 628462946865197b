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

from yf_model import rx  # noqa: E402

F = rx.FRAME_BEATS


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
}


# =============================================================================
# Files
# =============================================================================
def write_files(out, config, stimulus, model, notes):
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "config.txt", "w") as handle:
        handle.write("%d %d %d %d %d %d %d %d\n" % (
            config.lock_count, config.loss_count, config.faw_tolerance, config.pilot_window,
            config.pilot_threshold, config.los_timeout, int(config.loopback),
            len(stimulus.run)))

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
    lanes = rx.lane_words(np.stack([o.lanes for o in model.beats])) if model.beats else []
    with open(out / "expect_beats.hex", "w") as handle:
        for out_beat, word in zip(model.beats, lanes):
            optional = out_beat.optional and model.locks[out_beat.lock].get("end") == "stop"
            handle.write("%d %d %d %d %s\n" % (out_beat.cycle, int(optional), out_beat.first,
                                               out_beat.lock, word))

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
    builder = Builder(options.seed * 1000 + sorted(CASES).index(options.case))
    CASES[options.case](builder, config)
    stimulus = builder.stimulus()
    model = rx.FramerModel(config).run(stimulus)
    write_files(options.out, config, stimulus, model, builder.notes)
    print(open(options.out / "summary.txt").read(), end="")
    if not model.locks:
        print("ERROR: the case never locks, so it checks nothing")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
