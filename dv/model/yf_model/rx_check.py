#!/usr/bin/env python3
# =============================================================================
# rx_check.py : top-level receive stimulus and host RX scoreboard
# =============================================================================

import argparse
import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from yf_dec import siso, window  # noqa: E402
from yf_model import rx, rx_counters, tx  # noqa: E402
from yf_model.hexio import bits_from_hex, read_host_file, read_line_file  # noqa: E402

LATENCY_LIMIT = 512
RECOVERY_FRAMES = 4
LOOK_AHEAD = 3000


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
    for frame in options.faw_miss:
        llr[frame * rx.FRAME_POSITIONS + tx.DATA_POSITIONS[:tx.FAW_W]] = 0
    spans = [add_burst(llr, flat, frame, row, length, rng)
             for frame, row, length in options.burst]
    write_bursts("braided_block_row", [span - start for span in spans])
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


def add_burst(llr, bits, frame, row, length, rng):
    """Wrong-sign LLRs of random size on `length` FEC data bits around the
    boundary between frame rows `row - 1` and `row`, which lies at FEC data
    bit 4096 * row in both lanes (interface section 4.3)."""
    centre = tx.PAD_END + 4096 * row
    data = np.arange(centre - length // 2, centre + length - length // 2)
    span = frame * rx.FRAME_POSITIONS + (data // tx.DATA_PER_BEAT) * rx.BEAT_W + \
        tx.DATA_POSITIONS[data % tx.DATA_PER_BEAT]
    size = rng.integers(1, 16, size=len(span)).astype(np.int8)
    llr[span] = np.where(bits[span] == 1, size, -size)
    print("frame %d: burst of %d wrong FEC data LLRs across the start of frame row %d" % (
        frame, length, row))
    return span


def write_bursts(kind, spans):
    """First and last line beat of each burst in the file, for the cover point
    of the testbench and the lock check."""
    with open("line_bursts.txt", "w") as handle:
        for span in spans:
            handle.write("%s %d %d\n" % (kind, span.min() // rx.BEAT_W, span.max() // rx.BEAT_W))


def check_bursts(report, model, stimulus_cycles, path="line_bursts.txt"):
    """Every planted burst lies inside one lock of the model."""
    if not os.path.exists(path):
        return
    with open(path) as handle:
        bursts = [line.split() for line in handle if line.strip()]
    for kind, first, last in bursts:
        first, last = int(first), int(last)
        inside = last < len(stimulus_cycles) and any(
            lock["cycle"] < stimulus_cycles[first] and
            stimulus_cycles[last] < lock.get("end_cycle", 1 << 62) for lock in model.locks)
        report.check(inside, "%s burst on line beats %d to %d is not inside a lock" % (
            kind, first, last))
        print("%s burst on line beats %d to %d inside a lock: %s" % (kind, first, last, inside))


# =============================================================================
# Scoreboard input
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


def run_ends(runs):
    """Cycles of the stops and hardware resets, in order, with their kind."""
    return sorted((cycle, kind) for kind, cycle in runs if kind in ("stop", "reset"))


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
        data = tx.fec_from_lanes((lanes < 0).astype(np.uint8))
        distance = (reference != data).sum(axis=1)
        frames.append(int(distance.argmin()) if distance.min() < 100 else None)
    return frames


# =============================================================================
# Decoder prediction
# =============================================================================
@dataclass
class Expected:
    order: int
    lock: int
    frame: int
    position: int
    data: np.ndarray
    flag: int
    cycle: int
    optional: bool
    end: int
    end_kind: str
    lost: bool = False


def row_completion_position():
    """Frame-relative line position of the last bit of every frame row (both lanes)."""
    coded = (np.arange(tx.BLOCK_ROWS_PER_FRAME) + 1) * tx.B * tx.N - 1
    data = tx.PAD_END + np.maximum(tx.fec_position(0, coded), tx.fec_position(1, coded))
    return (data // tx.DATA_PER_BEAT) * rx.BEAT_W + tx.DATA_POSITIONS[data % tx.DATA_PER_BEAT]


def predict(model, ends):
    """Host beats of every lock from the framer model and the window model.

    A beat is optional when its last row is read in a frame beat that the
    framer may drop at a loss of lock. Every beat also carries the stop or
    hardware reset that ends its run, which empties the output FIFO.
    """
    events = []
    lock = None
    for out in model.beats:
        if lock is not None and out.lock != lock:
            events.append(("flush",))
        events.append(("beat", out.first, out.lanes))
        lock = out.lock
    handovers = window.Window(siso.Engine(), window.DEFAULT_SCALES).run(events)
    model.handovers = handovers

    last_beat = {}
    for number, out in enumerate(model.beats):
        last_beat[out.lock] = number
    by_lock = {}
    for handover in handovers:
        by_lock.setdefault(model.beats[handover.beat].lock, []).append(handover)

    scrambler = tx.scrambler_sequence()
    first_row, last_row = rx.host_beat_rows()
    expected = []
    for lock in sorted(by_lock):
        rows = by_lock[lock]
        if [row.row for row in rows] != list(range(len(rows))):
            raise RuntimeError("lock %d: the window model hands over rows out of order" % lock)
        info = np.empty((len(rows), rx.ROW_INFO_BITS), dtype=np.uint8)
        for row in rows:
            info[row.row, 0::2] = row.info[0]
            info[row.row, 1::2] = row.info[1]
        info = info.reshape(-1)
        fail = np.array([row.fail for row in rows])
        for frame in range(-(-len(rows) // tx.BLOCK_ROWS_PER_FRAME)):
            base = frame * tx.BLOCK_ROWS_PER_FRAME
            for position in range(tx.FRAME_HOST_BEATS):
                last = base + last_row[position]
                if last >= len(rows):
                    break
                start = base * rx.ROW_INFO_BITS + position * rx.BEAT_W
                data = info[start:start + rx.BEAT_W] ^ scrambler[start - base * rx.ROW_INFO_BITS:][:rx.BEAT_W]
                beat = rows[last].beat
                out = model.beats[beat]
                optional = out.optional or beat == last_beat[lock]
                end = next(((cycle, kind) for cycle, kind in ends if cycle > out.cycle),
                           (None, None))
                expected.append(Expected(len(expected), lock, frame, position, data,
                                         int(fail[base + first_row[position]:last + 1].any()),
                                         out.cycle, optional, *end))
    return expected


# =============================================================================
# Scoreboard
# =============================================================================
def match_in_order(report, expected, out_data, skippable):
    """Pairs of (expected, received index) in order, and the skippable beats
    left out. Every other beat left out is reported.

    A received beat that differs from the next predicted one is looked up
    further on, so that a run of missing beats is reported once and the
    beats after it are still compared.
    """
    pairs = []
    skipped = []
    index = 0
    missing = []
    number = 0
    while number < len(expected):
        beat = expected[number]
        if index >= len(out_data):
            (skipped if skippable(beat) else missing).append(beat)
            number += 1
            continue
        if not np.array_equal(out_data[index], beat.data):
            later = next((k for k in range(number + 1, min(number + LOOK_AHEAD, len(expected)))
                          if np.array_equal(out_data[index], expected[k].data)), None)
            if later is not None or beat.optional:
                for item in expected[number:later] if later is not None else [beat]:
                    (skipped if skippable(item) else missing).append(item)
                number = later if later is not None else number + 1
                continue
        pairs.append((expected[number], index))
        index += 1
        number += 1
    for beat in missing[:10]:
        report.check(False, "lock %d frame %d host beat %d, last row read with the line beat of cycle %d, not received" % (
            beat.lock, beat.frame, beat.position, beat.cycle))
    report.check(len(missing) <= 10, "%d predicted host beats not received" % len(missing))
    report.check(index == len(out_data), "%d host beats received beyond the predicted ones" % (
        len(out_data) - index))
    return pairs, skipped


def mark_lost_at_end(expected, out_data, out_cycle):
    """Mark the beats that a stop or a hardware reset may empty from the FIFO.

    A host beat leaves a fixed number of cycles after the frame beat that
    reads its last row, so with the host always ready the cycle in which it
    is due is known from the same position in other frames. A beat due by
    the logged stop cycle, or before the cycle of a reset, must be received.
    Beats of a position that never left are due at an unknown cycle and may
    be lost. Returns those positions.
    """
    pairs, _ = match_in_order(Report(), expected, out_data, lambda beat: True)
    latency = {}
    for beat, index in pairs:
        leave = int(out_cycle[index]) - beat.cycle
        latency[beat.position] = min(leave, latency.get(beat.position, leave))
    for beat in expected:
        if beat.end is not None:
            last = beat.end if beat.end_kind == "stop" else beat.end - 1
            beat.lost = beat.position not in latency or \
                beat.cycle + latency[beat.position] > last
    return {beat.position for beat in expected if beat.position not in latency}


def check_stopped_output(report, runs, out_cycle):
    """o_rx_tvalid may be high up to the cycle after the access phase of a
    stop, which is the logged stop cycle, and never while i_rst_n is low."""
    events = sorted((cycle, kind) for kind, cycle in runs)
    times = np.array([cycle for cycle, _ in events], dtype=np.int64)
    for index, cycle in enumerate(out_cycle):
        at = int(np.searchsorted(times, cycle, side="right")) - 1
        running = at >= 0 and (events[at][1] == "start" or
                               (events[at][1] == "stop" and cycle == events[at][0]))
        report.check(running, "host beat %d received in cycle %d while the receive direction "
                     "is stopped or in reset" % (index, cycle))


def check_lost_at_end(report, pairs, skipped, unknown):
    """Beats lost at the end of a run must be the last ones of that run, so
    every beat before a received one of the same run must have arrived."""
    last_received = {}
    for beat, _ in pairs:
        if beat.end is not None:
            last_received[beat.end] = max(beat.order, last_received.get(beat.end, -1))
    lost = [beat for beat in skipped if not beat.optional]
    for beat in lost:
        report.check(beat.order > last_received.get(beat.end, -1),
                     "lock %d frame %d host beat %d not received, but a later host beat of the "
                     "run that ends with the %s in cycle %d was" % (
                         beat.lock, beat.frame, beat.position, beat.end_kind, beat.end))
    for end in sorted({beat.end for beat in lost}):
        kind = next(beat.end_kind for beat in lost if beat.end == end)
        print("%d host beats not transferred before the %s in cycle %d, emptied by it" % (
            sum(beat.end == end for beat in lost), kind, end))
    blind = sum(beat.position in unknown for beat in lost)
    if blind:
        print("%d of them hold a position that never left, so only their order is checked" %
              blind)


def match_with_drops(report, expected, out_user, out_data):
    """Pairs of (expected, received index), with the beats dropped in between."""
    pairs = []
    next_beat = 0
    drops = 0
    for index in range(len(out_data)):
        skipped = 0
        while next_beat < len(expected) and not np.array_equal(out_data[index],
                                                              expected[next_beat].data):
            skipped += int(not expected[next_beat].optional)
            next_beat += 1
        if not report.check(next_beat < len(expected),
                            "host beat %d received matches no predicted beat" % index):
            break
        if skipped:
            report.check(out_user[index] == 1, "host beat %d: first beat after %d dropped is not "
                         "flagged" % (index, skipped))
        else:
            pairs.append((expected[next_beat], index))
        drops += skipped
        next_beat += 1
    drops += sum(1 for beat in expected[next_beat:] if not beat.optional)
    return pairs, drops


def after_optional_skips(expected, out_data):
    """Received beats that follow only optional beats left out.

    An optional beat left out either never completed or completed and was
    dropped at a full output FIFO, which flags the next beat that enters it
    (interface section 9.6), so such a beat may be flagged whatever its rows.
    """
    found = set()
    next_beat = 0
    for index in range(len(out_data)):
        start = next_beat
        while next_beat < len(expected) and not np.array_equal(out_data[index],
                                                              expected[next_beat].data):
            next_beat += 1
        if next_beat >= len(expected):
            break
        skipped = expected[start:next_beat]
        if skipped and all(beat.optional for beat in skipped):
            found.add(index)
        next_beat += 1
    return found


def check_beat(report, beat, index, out_cycle, out_data, out_user, drop_flag=False):
    """Data and tuser of one host beat against the decoder model. With
    drop_flag the beat may also be flagged as the first after a drop."""
    where = "lock %d frame %d host beat %d (cycle %d)" % (
        beat.lock, beat.frame, beat.position, out_cycle[index])
    differ = int((out_data[index] != beat.data).sum())
    report.check(differ == 0, "%s: %d bits differ from the decoder model" % (where, differ))
    report.check(out_user[index] == beat.flag or (drop_flag and out_user[index] == 1),
                 "%s: tuser %d, model %d" % (where, out_user[index], beat.flag))
    return where


def check(options):
    report = Report()
    source = np.load("rx_source.npz") if os.path.exists("rx_source.npz") else None
    runs = read_runs("rx_runs.txt")
    out_cycle, out_user, out_data = read_host_rx("host_rx.hex")
    print("%d host RX beats, %d flagged" % (len(out_cycle), int(out_user.sum())))

    if options.mode == "loopback":
        _, host_cycles, host = read_host_file("host.hex")
        _, line_cycles, line_bits, _ = read_line_file("line.hex")
        frames_sent = -(-(len(host) + 2 * tx.FRAME_HOST_BEATS) // tx.FRAME_HOST_BEATS)
        host_all = np.zeros((frames_sent * tx.FRAME_HOST_BEATS, rx.BEAT_W), np.uint8)
        host_all[:len(host)] = host
        bits = tx.TxModel(frames_sent).run(host_all)
        stimulus_cycles, beats = line_cycles, rx.clean_llrs(line_bits)
        host_beats = host_all
    else:
        stimulus_cycles, beats = read_line_log("line_rx.log")
        bits = source["bits"]
        host_beats = source["host"]

    end = int(max(stimulus_cycles.max(initial=0), out_cycle.max(initial=0),
                  max(c for _, c in runs))) + 2
    stimulus = stimulus_from(stimulus_cycles, beats, runs, end)
    model = rx_counters.CountingFramer(rx.FramerConfig()).run(stimulus)
    frames = lock_frames(model, bits)
    print("model: %s, locks in cycles %s, TX frames %s" % (
        model.counts(), [lock["cycle"] for lock in model.locks], frames))
    report.check(len(model.locks) > 0, "the model never locks on the driven line")
    for index, frame in enumerate(frames):
        report.check(frame is not None, "lock %d: no TX frame matches its first frame" % index)
    expected = predict(model, run_ends(runs))
    print("window model: %d host beats complete, %d optional, %d flagged" % (
        len(expected), sum(beat.optional for beat in expected),
        sum(beat.flag for beat in expected)))

    after_optional = set()
    if options.mode in ("counters", "backpressure"):
        after_optional = after_optional_skips(expected, out_data)
    if options.mode == "counters":
        pairs, _ = match_with_drops(report, expected, out_user, out_data)
        rx_counters.check(report, model, expected, out_cycle, out_user, out_data)
    elif options.mode == "backpressure":
        pairs, drops = match_with_drops(report, expected, out_user, out_data)
        counted = None
        with open("tb_results.txt") as handle:
            for line in handle:
                if line.startswith("fifo_drops"):
                    counted = int(line.split()[1])
        report.check(drops > 0, "no host beat was dropped under backpressure")
        report.check(counted == drops, "CNT_FIFO_DROPS reads %s, %d beats were dropped" % (
            counted, drops))
        print("%d host beats dropped, CNT_FIFO_DROPS %s" % (drops, counted))
    else:
        unknown = mark_lost_at_end(expected, out_data, out_cycle)
        pairs, skipped = match_in_order(report, expected, out_data,
                                        lambda beat: beat.optional or beat.lost)
        check_lost_at_end(report, pairs, skipped, unknown)
    check_stopped_output(report, runs, out_cycle)

    # data and flags against the model, data against the transmitter
    clean = options.mode not in ("awgn", "latency", "counters")
    unflagged_wrong = 0
    for beat, index in pairs:
        where = check_beat(report, beat, index, out_cycle, out_data, out_user,
                           index in after_optional)
        frame = frames[beat.lock]
        sent = None if frame is None else (frame + beat.frame) * tx.FRAME_HOST_BEATS + beat.position
        if sent is not None and sent < len(host_beats) and not out_user[index]:
            wrong = int((out_data[index] != host_beats[sent]).sum())
            unflagged_wrong += int(wrong > 0)
            if clean:
                report.check(wrong == 0, "%s: %d wrong bits without tuser on an error-free line" % (
                    where, wrong))
    print("%d beats compared with the model, %d unflagged beats differ from the transmitted ones" % (
        len(pairs), unflagged_wrong))

    measure_latency(report, options, model, stimulus, stimulus_cycles, pairs, out_cycle)
    if options.mode != "loopback":
        check_bursts(report, model, stimulus_cycles)
    if options.alarms:
        rx_counters.check_alarms(report, model, expected, out_cycle, out_user, out_data,
                                 options.alarms.split(","))

    if options.mode == "recovery":
        impairment = int(stimulus_cycles[min(options.impairment_beat, len(stimulus_cycles) - 1)])
        relocks = [lock["cycle"] for lock in model.locks if lock["cycle"] > impairment]
        first_clean = None
        for beat, index in pairs:
            if out_cycle[index] > impairment and model.locks[beat.lock]["cycle"] > impairment and \
                    not out_user[index]:
                first_clean = int(out_cycle[index])
                break
        report.check(bool(relocks), "no relock after the impairment")
        report.check(first_clean is not None and
                     first_clean - impairment <= RECOVERY_FRAMES * rx.FRAME_BEATS + LATENCY_LIMIT,
                     "clean output resumed %s cycles after the impairment" % (
                         None if first_clean is None else first_clean - impairment))
        if relocks and first_clean is not None:
            print("impairment in cycle %d: relock after %.2f frames, first unflagged host beat "
                  "after %.2f frames" % (impairment, (relocks[0] - impairment) / rx.FRAME_BEATS,
                                         (first_clean - impairment) / rx.FRAME_BEATS))

    print("%d checks, %d failed" % (report.checks, report.failures))
    return 0 if report.failures == 0 and report.checks > 0 else 1


def measure_latency(report, options, model, stimulus, stimulus_cycles, pairs, out_cycle):
    """Latency of every host beat received in order.

    The limit holds only with the line valid in every cycle from the first
    line beat of a host beat to its output. A position leaves a fixed number
    of cycles after the frame beat that reads its last row, with or without
    gaps, so with the line valid in every cycle its latency from the line
    beat that completes that row is the same in every frame.
    """
    if options.mode in ("backpressure", "counters"):
        return
    segment_of_cycle = np.cumsum(np.diff(np.concatenate([[0], stimulus.run])) == 1)
    taken = stimulus.run[stimulus_cycles] == 1
    first_position, last_position = host_beat_positions()
    row_position = row_completion_position()
    _, last_row = rx.host_beat_rows()
    first_latency, last_latency, row_latency = [], [], {}
    steady = {}
    for beat, index in pairs:
        lock = model.locks[beat.lock]
        segment = segment_of_cycle[lock["cycle"]]
        beat_cycles = stimulus_cycles[taken & (segment_of_cycle[stimulus_cycles] == segment)]
        base = lock["position"] + beat.frame * rx.FRAME_POSITIONS
        first = (base + first_position[beat.position]) // rx.BEAT_W
        last = (base + last_position[beat.position]) // rx.BEAT_W
        row = (base + row_position[last_row[beat.position]]) // rx.BEAT_W
        if max(first, last, row) >= len(beat_cycles):
            continue
        leave = int(out_cycle[index])
        steady.setdefault(beat.position, set()).add(leave - beat.cycle)
        if not stimulus.valid[beat_cycles[first]:leave + 1].all():
            continue
        first_latency.append(leave - int(beat_cycles[first]))
        last_latency.append(leave - int(beat_cycles[last]))
        row_latency.setdefault(beat.position, set()).add(leave - int(beat_cycles[row]))
        report.check(first_latency[-1] <= LATENCY_LIMIT, "lock %d frame %d host beat %d: %d cycles "
                     "from its first line beat" % (beat.lock, beat.frame, beat.position,
                                                   first_latency[-1]))
    if first_latency:
        print("latency with the line valid in every cycle, %d host beats: from the first line beat "
              "%d to %d cycles, from the last %d to %d cycles" % (
                  len(first_latency), min(first_latency), max(first_latency), min(last_latency),
                  max(last_latency)))
        values = sorted(set().union(*row_latency.values()))
        print("from the line beat completing the last row: %d to %d cycles" % (values[0], values[-1]))
    spread = [p for p, v in row_latency.items() if len(v) > 1]
    moving = [p for p, v in steady.items() if len(v) > 1]
    print("host beat positions whose latency changes between frames: %d with the line valid in "
          "every cycle, %d measured from the frame beat of the last row" % (len(spread), len(moving)))
    report.check(not moving, "%d host beat positions leave a varying number of cycles after the "
                 "frame beat that reads their last row" % len(moving))
    if options.mode == "latency":
        report.check(len(row_latency) > tx.FRAME_HOST_BEATS // 2,
                     "only %d host beat positions measured with the line valid in every cycle" %
                     len(row_latency))
        report.check(not spread, "latency differs between frames for %d host beat positions" %
                     len(spread))


def host_beat_positions():
    """Frame-relative line positions of the first and last bit of every host beat."""
    info = np.arange(tx.FRAME_INFO_BITS)
    lane = info % 2
    m = info // 2
    pair = m // tx.LANE_INFO_PER_PAIR
    row = (m % tx.LANE_INFO_PER_PAIR) // tx.INFO_PER_ROW
    column = m % tx.INFO_PER_ROW
    coded = pair * tx.LANE_CODED_PER_PAIR + row * tx.N + column
    data = tx.PAD_END + tx.fec_position(lane, coded)
    position = (data // tx.DATA_PER_BEAT) * rx.BEAT_W + tx.DATA_POSITIONS[data % tx.DATA_PER_BEAT]
    position = position.reshape(tx.FRAME_HOST_BEATS, rx.BEAT_W)
    return position.min(axis=1), position.max(axis=1)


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
    gen.add_argument("--faw-miss", type=int, nargs="*", default=[],
                     help="TX frames whose FAW LLRs are zero, so the framer misses them")
    gen.add_argument("--burst", nargs="*", default=[], metavar="FRAME:ROW:LENGTH",
                     type=lambda text: tuple(int(word) for word in text.split(":")),
                     help="wrong LLRs across the start of a frame row")
    chk = sub.add_parser("check")
    chk.add_argument("--mode", required=True, choices=[
        "clean", "loopback", "awgn", "throughput", "latency", "recovery", "backpressure", "reset",
        "counters", "mode_switch"])
    chk.add_argument("--impairment-beat", type=int, default=0)
    chk.add_argument("--impairment-cycle", type=int)
    chk.add_argument("--alarms", default="", help="also check the alarm polls, each named "
                     "alarm (SD, SF) must be raised and cleared")
    options = parser.parse_args()
    if options.command == "gen":
        return generate(options)
    if options.mode == "mode_switch":
        from yf_model import rx_mode
        return rx_mode.check(options)
    return check(options)


if __name__ == "__main__":
    sys.exit(main())
