#!/usr/bin/env python3
# =============================================================================
# rx_check.py : top-level receive stimulus and host RX scoreboard
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from yf_model import rx, tx  # noqa: E402
from yf_model.hexio import bits_from_hex, read_host_file, read_line_file  # noqa: E402

LATENCY_LIMIT = 512
RECOVERY_FRAMES = 4
# Host beats of a lock cannot leave before the window has taken this many
# beats, which separates them from the beats of the lock before.
FIRST_OUTPUT_BEATS = 300


class Report:
    def __init__(self):
        self.checks = 0
        self.failures = 0

    def check(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures += 1
            if self.failures <= 20:
                print("ERROR: %s" % message)
        return condition


# =============================================================================
# Stimulus
# =============================================================================
def generate(options):
    rng = np.random.default_rng(options.seed)
    bits, host = rx.tx_line_bits(options.frames, rng)
    start = int(rng.integers(0, rx.FRAME_BEATS - 100)) * rx.BEAT_W + int(rng.integers(0, 1024))
    flat = bits.reshape(-1)
    llr = rx.clean_llrs(flat)
    if options.esn0 is not None:
        noisy = rx.awgn_llrs(flat, options.esn0, rng, metric=options.metric)
        first = options.noisy_from * rx.FRAME_POSITIONS
        llr[first:] = noisy[first:]
    llr = llr[start:]
    count = len(llr) // rx.BEAT_W
    if options.beats:
        count = min(count, options.beats)
    words = rx.llr_words(llr[:count * rx.BEAT_W].reshape(count, rx.BEAT_W))
    with open("line_llr.hex", "w") as handle:
        handle.write("\n".join(words) + "\n")
    np.savez_compressed("rx_source.npz", host=host, bits=bits, start=start)
    print("%d frames, %d line beats from line bit %d, Es/N0 %s" % (
        options.frames, count, start, options.esn0))
    return 0


# =============================================================================
# Scoreboard
# =============================================================================
def read_runs(path):
    runs = []
    with open(path) as handle:
        for line in handle:
            kind, cycle = line.split()
            runs.append((kind, int(cycle)))
    return runs


def read_line_log(path):
    cycles, words = [], []
    with open(path) as handle:
        for line in handle:
            cycle, word = line.split()
            cycles.append(int(cycle))
            words.append(word)
    bits = bits_from_hex(words, rx.BEAT_W * 5) if words else np.zeros((0, rx.BEAT_W * 5))
    llr = np.packbits(bits.reshape(len(words), rx.BEAT_W, 5), axis=-1, bitorder="little")
    llr = llr[..., 0].astype(np.int16)
    llr = np.where(llr >= 16, llr - 32, llr).astype(np.int8)
    return np.array(cycles, dtype=np.int64), llr


def read_host_rx(path):
    cycles, users, words = [], [], []
    with open(path) as handle:
        for line in handle:
            _, cycle, user, word = line.split()
            cycles.append(int(cycle))
            users.append(int(user))
            words.append(word)
    data = bits_from_hex(words, rx.BEAT_W) if words else np.zeros((0, rx.BEAT_W), np.uint8)
    return np.array(cycles, dtype=np.int64), np.array(users, dtype=np.uint8), data


def stimulus_from(cycles, beats, runs, end):
    run = np.zeros(end, dtype=np.uint8)
    state = 0
    last = 0
    for kind, cycle in sorted(runs, key=lambda item: item[1]):
        run[last:cycle] = state
        state = 1 if kind == "start" else 0
        last = cycle
    run[last:] = state
    valid = np.zeros(end, dtype=np.uint8)
    beat = np.full(end, -1, dtype=np.int64)
    valid[cycles] = 1
    beat[cycles] = np.arange(len(cycles))
    return rx.Stimulus(run, valid, beat, beats)


def lock_frames(model, bits):
    """TX frame of the first frame of every lock, found from its frame beat 1."""
    frames = []
    reference = bits.reshape(-1, rx.FRAME_BEATS, rx.BEAT_W)[:, 1, tx.DATA_POSITIONS]
    for lock in range(len(model.locks)):
        beat = [b for b in model.beats if b.lock == lock and b.frame_beat == 1]
        if not beat:
            frames.append(None)
            continue
        lanes = beat[0].lanes
        data = np.empty(tx.DATA_PER_BEAT, dtype=np.uint8)
        data[0::2] = lanes[0] < 0
        data[1::2] = lanes[1] < 0
        distance = (reference != data).sum(axis=1)
        frames.append(int(distance.argmin()) if distance.min() < 100 else None)
    return frames


def check(options):
    report = Report()
    source = np.load("rx_source.npz") if os.path.exists("rx_source.npz") else None
    runs = read_runs("rx_runs.txt")
    out_cycle, out_user, out_data = read_host_rx("host_rx.hex")
    print("%d host RX beats, %d flagged" % (len(out_cycle), int(out_user.sum())))

    if options.mode == "loopback":
        _, host_cycles, host = read_host_file("host.hex")
        _, line_cycles, line_bits, _ = read_line_file("line.hex")
        host_all = np.zeros((len(host) + 2 * tx.FRAME_HOST_BEATS, rx.BEAT_W), np.uint8)
        host_all[:len(host)] = host
        bits = tx.TxModel(-(-len(host_all) // tx.FRAME_HOST_BEATS)).run(
            np.resize(host_all, (-(-len(host_all) // tx.FRAME_HOST_BEATS) * tx.FRAME_HOST_BEATS,
                                 rx.BEAT_W)))
        stimulus_cycles, beats = line_cycles, rx.clean_llrs(line_bits)
        host_beats = host_all
    else:
        stimulus_cycles, beats = read_line_log("line_rx.log")
        bits = source["bits"]
        host_beats = source["host"]

    end = int(max(stimulus_cycles.max(initial=0), out_cycle.max(initial=0),
                  max(c for _, c in runs))) + 2
    stimulus = stimulus_from(stimulus_cycles, beats, runs, end)
    model = rx.FramerModel(rx.FramerConfig()).run(stimulus)
    frames = lock_frames(model, bits)
    print("model: %s, locks %s, TX frames %s" % (model.counts(), [l["cycle"] for l in model.locks],
                                                 frames))
    report.check(len(model.locks) > 0, "the model never locks on the driven line")

    # line beat cycles of every run segment, for the latency
    segment_of_cycle = np.cumsum(np.diff(np.concatenate([[0], stimulus.run])) == 1)
    last_position = rx.host_beat_last_position()
    history = rx.history_flags()

    ends = [e.cycle for e in model.events if e.kind in ("loss", "los") or
            (e.kind == "flush" and e.cause == "stop")]
    lock_cycles = [l["cycle"] for l in model.locks]
    latencies = {}
    resumed = []
    for index, lock in enumerate(model.locks):
        frame = frames[index]
        if not report.check(frame is not None, "lock %d: no TX frame matches its first frame" % index):
            continue
        until = min([c for c in ends if c >= lock["cycle"]], default=end)
        later = lock_cycles[index + 1] if index + 1 < len(lock_cycles) else None
        mine = (out_cycle > lock["cycle"] + FIRST_OUTPUT_BEATS) & \
            ((out_cycle <= later + FIRST_OUTPUT_BEATS) if later is not None else True)
        picked = np.flatnonzero(mine)
        segment = segment_of_cycle[lock["cycle"]]
        beat_cycles = stimulus_cycles[segment_of_cycle[stimulus_cycles] == segment]

        expected_index = 0
        for number in picked:
            if options.mode == "backpressure":
                while expected_index < len(host_beats) - frame * 999 and not np.array_equal(
                        out_data[number], host_beats[frame * 999 + expected_index]):
                    expected_index += 1
                skipped = expected_index > 0 and number > picked[0] and \
                    expected_index != previous + 1
                if skipped:
                    report.check(out_user[number] == 1,
                                 "lock %d host beat %d: first beat after a drop is not flagged" % (
                                     index, expected_index))
                previous = expected_index
            k = expected_index
            if frame * 999 + k >= len(host_beats):
                report.check(False, "lock %d: host beat %d beyond the transmitted ones" % (index, k))
                break
            wanted = host_beats[frame * 999 + k]
            correct = np.array_equal(out_data[number], wanted)
            flag = int(out_user[number])
            in_history = k < tx.FRAME_HOST_BEATS and history[k]
            report.check(correct or flag, "lock %d host beat %d: wrong data without tuser (%d bits)" % (
                index, k, int((out_data[number] != wanted).sum())))
            if options.mode in ("clean", "loopback", "throughput", "latency", "reset",
                                "backpressure"):
                report.check(correct, "lock %d host beat %d: %d wrong bits on an error-free line" % (
                    index, k, int((out_data[number] != wanted).sum())))
                if options.mode != "backpressure":
                    report.check(flag == int(in_history), "lock %d host beat %d: tuser %d, expected %d" % (
                        index, k, flag, int(in_history)))
            if correct and not flag and not resumed:
                resumed.append(out_cycle[number])
            if correct:
                frame_index, position = divmod(k, tx.FRAME_HOST_BEATS)
                stream = lock["position"] + frame_index * rx.FRAME_POSITIONS + last_position[position]
                line_beat = stream // rx.BEAT_W
                if line_beat < len(beat_cycles):
                    latency = int(out_cycle[number] - beat_cycles[line_beat])
                    latencies.setdefault(position, set()).add(latency)
                    report.check(latency <= LATENCY_LIMIT, "lock %d host beat %d: latency %d cycles" % (
                        index, k, latency))
            expected_index += 1

        # completeness: beats whose last bit came 512 cycles before the end
        due = 0
        for k in range(0, 40 * tx.FRAME_HOST_BEATS):
            frame_index, position = divmod(k, tx.FRAME_HOST_BEATS)
            stream = lock["position"] + frame_index * rx.FRAME_POSITIONS + last_position[position]
            line_beat = stream // rx.BEAT_W
            if line_beat >= len(beat_cycles) or beat_cycles[line_beat] + LATENCY_LIMIT >= until:
                break
            due = k + 1
        if options.mode != "backpressure":
            report.check(len(picked) >= due, "lock %d: %d host beats received, %d due" % (
                index, len(picked), due))
        print("lock %d: TX frame %d, %d host beats received, %d due" % (index, frame, len(picked), due))

    if latencies:
        values = sorted(set().union(*latencies.values()))
        print("latency from the line beat of the last bit: %d to %d cycles" % (values[0], values[-1]))
        if options.mode == "latency":
            spread = [p for p, v in latencies.items() if len(v) > 1]
            report.check(not spread, "latency differs between frames for %d host beat positions" % len(spread))
            report.check(len(values) == 1, "latency is not one fixed number of cycles (%d values)" % len(values))

    if options.mode == "recovery":
        impairment = options.impairment_cycle
        if impairment is None:
            impairment = int(stimulus_cycles[min(options.impairment_beat, len(stimulus_cycles) - 1)])
        after = [c for c in out_cycle[(out_cycle > impairment)]]
        clean_after = [int(out_cycle[i]) for i in range(len(out_cycle)) if out_cycle[i] > impairment
                       and not out_user[i]]
        first_clean = None
        for i in range(len(out_cycle)):
            if out_cycle[i] > impairment + LATENCY_LIMIT and not out_user[i]:
                first_clean = int(out_cycle[i])
                break
        report.check(len(model.locks) >= 2, "no relock after the impairment")
        report.check(first_clean is not None and
                     first_clean - impairment <= RECOVERY_FRAMES * rx.FRAME_BEATS + LATENCY_LIMIT,
                     "clean output resumed %s cycles after the impairment" % (
                         None if first_clean is None else first_clean - impairment))
        print("impairment in cycle %d, %d beats after it, %d unflagged" % (
            impairment, len(after), len(clean_after)))

    if options.mode == "backpressure":
        drops = None
        with open("tb_results.txt") as handle:
            for line in handle:
                if line.startswith("fifo_drops"):
                    drops = int(line.split()[1])
        report.check(drops is not None and drops > 0, "CNT_FIFO_DROPS reads %s under backpressure" % drops)

    print("%d checks, %d failed" % (report.checks, report.failures))
    return 0 if report.failures == 0 and report.checks > 0 else 1


def main():
    parser = argparse.ArgumentParser(description="Receive stimulus and host RX scoreboard.")
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--frames", type=int, default=5)
    gen.add_argument("--beats", type=int, default=0)
    gen.add_argument("--esn0", type=float)
    gen.add_argument("--noisy-from", type=int, default=0, help="first TX frame with noise")
    gen.add_argument("--metric", default="exact", choices=["exact", "maxlog"])
    chk = sub.add_parser("check")
    chk.add_argument("--mode", required=True, choices=[
        "clean", "loopback", "awgn", "throughput", "latency", "recovery", "backpressure", "reset"])
    chk.add_argument("--impairment-beat", type=int, default=0)
    chk.add_argument("--impairment-cycle", type=int)
    options = parser.parse_args()
    if options.command == "gen":
        return generate(options)
    if options.mode == "awgn":
        try:
            from yf_dec import window  # noqa: F401
        except ImportError:
            print("ERROR: the windowed decoder model yf_dec/window.py is not available, so data "
                  "and tuser cannot be predicted")
            return 1
        print("ERROR: the windowed decoder model is present but not yet connected to this "
              "scoreboard")
        return 1
    return check(options)


if __name__ == "__main__":
    sys.exit(main())
