#!/usr/bin/env python3
# =============================================================================
# stc_rx_check.py : staircase receive stimulus and host RX scoreboard
# =============================================================================

import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from yf_model import rx, rx_counters, rx_mode, stc, stc_dec, stc_dec_galois, stc_rx, tx  # noqa: E402
from yf_model import rx_check as base  # noqa: E402
from yf_model.hexio import read_host_file, read_line_file  # noqa: E402

# cycles over which the egress queue of host beats can build up
QUEUE_CYCLES = 320

# cycles around a modelled lock in which STATUS.RX_LOCKED is not decided
LOCK_MARGIN = 40

MODES = ("clean", "awgn", "patterns", "full_rate", "backpressure", "reset", "recovery",
         "mode_change", "loopback")


def pairs_of(text, kinds):
    """'a:b:c' into a tuple of the given kinds."""
    words = text.split(":")
    if len(words) != len(kinds):
        raise argparse.ArgumentTypeError("%s does not have %d fields" % (text, len(kinds)))
    return tuple(kind(word) for kind, word in zip(kinds, words))


def stall_of(text):
    """FRAME:BLOCK, or FRAME:BLOCK:FIRST-LAST with the range of the planted rows."""
    words = text.split(":")
    if len(words) == 2:
        return int(words[0]), int(words[1]), (0, stc.ROWS - 1)
    if len(words) == 3 and "-" in words[2]:
        first, last = (int(word) for word in words[2].split("-"))
        return int(words[0]), int(words[1]), (first, last)
    raise argparse.ArgumentTypeError("%s is not FRAME:BLOCK[:FIRST-LAST]" % text)


# =============================================================================
# Stimulus
# =============================================================================
def generate(options):
    rng = np.random.default_rng(options.seed)
    notes = []
    replayed = []
    if options.replay:
        esn0_db, seed, count = options.replay
        line, replayed = stc_rx.replay_line(esn0_db, seed, count, options.lead)
        notes.append("frames %d to %d: the first %d frames of the job of make ber-stc with seed "
                     "%d at Es/N0 %.2f dB, after frames of zero information" % (
                         options.lead, options.lead + count - 1, count, seed, esn0_db))
    else:
        line = stc_rx.StcLine(options.frames, rng)

    # planted staircase patterns ahead of the inner code
    stalls = np.zeros((0, 10), dtype=np.int64)
    for frame, block, row_range in options.stall:
        rows, columns, row_miss, column_miss = stc_rx.plant_stall(line, frame, block, rng,
                                                                  row_range)
        stalls = np.vstack([stalls, np.concatenate([[frame, block], rows, columns])])
        notes.append("frame %d block %d: 4 x 4 pattern in rows %s and columns %s, a decoder "
                     "without the parity rules would flip component bits %s of each row and %s "
                     "of each column" % (frame, block, rows.tolist(), columns.tolist(),
                                         row_miss.tolist(), column_miss.tolist()))
    stc_bits = line.line_bits()
    flat = stc_bits.reshape(-1)
    llr = rx.clean_llrs(flat)
    for frame, words in enumerate(replayed):
        stc_rx.replay_llrs(llr, options.lead + frame, words)
    for frame, esn0_db in options.noise:
        stc_rx.add_noise(llr, flat, frame, esn0_db, rng, options.metric)
        notes.append("frame %d: AWGN at Es/N0 %.2f dB" % (frame, esn0_db))
    spans = []
    for frame, block, length in options.burst:
        span = stc_rx.add_burst(llr, flat, frame, block, length, rng)
        spans.append(span)
        notes.append("frame %d: burst of %d wrong FEC data LLRs across the start of block %d, "
                     "line beats %d to %d of the frame" % (
                         frame, len(span), block, (span[0] % stc_rx.FRAME_POSITIONS) // rx.BEAT_W,
                         (span[-1] % stc_rx.FRAME_POSITIONS) // rx.BEAT_W))
    for frame in options.zeros:
        beat = int(rng.integers(1, stc_rx.FRAME_BEATS))
        count = stc_rx.add_zeros(llr, frame, beat, 0.01, rng)
        notes.append("frame %d: line beat %d and %d LLRs in all zero" % (frame, beat, count))
    for frame in options.ties:
        count = stc_rx.add_ties(llr, flat, frame, 60, rng)
        notes.append("frame %d: %d codewords with tied LLRs, -15 written as -16" % (frame, count))
    for frame in options.faw_miss:
        llr[frame * stc_rx.FRAME_POSITIONS + tx.DATA_POSITIONS[:tx.FAW_W]] = 0
        notes.append("frame %d: FAW LLRs zero" % frame)

    # braided frames before or after the staircase ones for the mode changes
    brd_host = np.zeros((0, rx.BEAT_W), dtype=np.uint8)
    brd_bits = np.zeros((0, rx.BEAT_W), dtype=np.uint8)
    parts = [("staircase", llr)]
    if options.braided_before or options.braided_after:
        frames = options.braided_before + options.braided_after
        brd_bits, brd_host = rx.tx_line_bits(frames, rng)
        brd_llr = rx.clean_llrs(brd_bits.reshape(-1))
        split = options.braided_before * rx.FRAME_POSITIONS
        if options.braided_before:
            parts.insert(0, ("braided", brd_llr[:split]))
        if options.braided_after:
            parts.append(("braided", brd_llr[split:]))
    layout = []
    offset = 0
    for mode, part in parts:
        layout.append((mode, offset))
        offset += len(part)
    stream = np.concatenate([part for _, part in parts])

    frame_beats = rx.FRAME_BEATS if parts[0][0] == "braided" else stc_rx.FRAME_BEATS
    first_beat = options.start_beat if options.start_beat is not None else \
        int(rng.integers(0, frame_beats - 100))
    start = first_beat * rx.BEAT_W + int(rng.integers(0, rx.BEAT_W))
    stream = stream[start:]
    staircase_offset = dict(layout)["staircase"]
    base.write_bursts("staircase_block", [staircase_offset + span - start for span in spans])
    count = len(stream) // rx.BEAT_W
    if options.beats:
        count = min(count, options.beats)
    words = rx.llr_words(stream[:count * rx.BEAT_W].reshape(count, rx.BEAT_W))
    with open("line_llr.hex", "w") as handle:
        handle.write("\n".join(words) + "\n")
    np.savez_compressed("stc_source.npz", host=line.host, bits=stc_bits, brd_host=brd_host,
                        brd_bits=brd_bits, start=start, stalls=stalls, lead=options.lead,
                        watch=np.array(options.watch, dtype=np.int64).reshape(-1, 2))
    for mode, first in layout:
        print("%s frames from line beat %.2f of the file" % (mode, (first - start) / rx.BEAT_W))
    for note in notes:
        print(note)
    print("%d staircase frames, %d line beats from line bit %d" % (line.frames, count, start))
    return 0


# =============================================================================
# Identification of the transmitted frames
# =============================================================================
def stc_lock_frame(model, lock, bits):
    """Transmitted staircase frame of the first frame of a lock, from the hard
    decisions of the codewords completed in its frame beat 1."""
    beat = [out for out in model.beats if out.lock == lock and out.frame_beat == 1]
    if not beat:
        return None
    words, _ = stc.inner_words_from_line(bits)
    seen = (beat[0].lanes < 0).astype(np.uint8)
    first = beat[0].word
    reference = words[:, first:first + len(seen)]
    distance = (reference != seen[None]).sum(axis=(1, 2))
    return int(distance.argmin()) if distance.min() < 100 else None


def brd_lock_frame(model, lock, bits):
    proxy = SimpleNamespace(beats=[out for out in model.beats if out.lock == lock],
                            locks=model.locks)
    return base.lock_frames(proxy, bits)[lock]


# =============================================================================
# Latency
# =============================================================================
def measure_latency(report, model, stimulus, stimulus_cycles, pairs, out_cycle, strict):
    """Latency of every staircase host beat received in order.

    A position leaves a fixed number of cycles after the line beat that
    completes the frame beat of its last egress read. Egress sends one host
    beat per cycle, so a gap in the line can shorten the queue ahead of it,
    and this is checked only where the line is valid from QUEUE_CYCLES before
    that line beat to the output. With the line valid in every cycle from its
    first line beat to its output, a host beat must leave at most
    LATENCY_LIMIT cycles after that first line beat, and the same number of
    cycles after it in every frame."""
    segment_of_cycle = np.cumsum(np.diff(np.concatenate([[0], stimulus.run])) == 1)
    taken = stimulus.run[stimulus_cycles] == 1
    first_position, _ = stc_rx.host_beat_positions()
    steady, full = {}, {}
    measured = []
    for beat, index in pairs:
        if beat.mode != "staircase":
            continue
        leave = int(out_cycle[index])
        lock = model.locks[beat.lock]
        if leave < len(stimulus.valid) and \
                stimulus.valid[max(lock["cycle"], beat.cycle - QUEUE_CYCLES):leave + 1].all():
            steady.setdefault(beat.position, set()).add(leave - beat.cycle)
        segment = segment_of_cycle[lock["cycle"]]
        beat_cycles = stimulus_cycles[taken & (segment_of_cycle[stimulus_cycles] == segment)]
        first = (lock["position"] + beat.frame * stc_rx.FRAME_POSITIONS +
                 first_position[beat.position]) // rx.BEAT_W
        if first >= len(beat_cycles) or not stimulus.valid[beat_cycles[first]:leave + 1].all():
            continue
        latency = leave - int(beat_cycles[first])
        measured.append(latency)
        full.setdefault(beat.position, set()).add(latency)
        report.check(latency <= stc_rx.LATENCY_LIMIT, "lock %d frame %d host beat %d: %d cycles "
                     "from the line beat of its first bit" % (beat.lock, beat.frame,
                                                               beat.position, latency))
    moving = [p for p, values in steady.items() if len(values) > 1]
    spread = [p for p, values in full.items() if len(values) > 1]
    if measured:
        print("latency from the line beat of the first bit, line valid in every cycle, %d host "
              "beats at %d positions: %d to %d cycles, limit %d" % (
                  len(measured), len(full), min(measured), max(measured), stc_rx.LATENCY_LIMIT))
    print("host beat positions whose latency changes between frames: %d from the line beat of "
          "the last egress read, %d from the first bit with the line valid" % (len(moving),
                                                                              len(spread)))
    report.check(not moving, "%d host beat positions leave a varying number of cycles after the "
                 "line beat of their last egress read, for example %s" % (
                     len(moving), sorted(moving)[:5]))
    if strict:
        report.check(len(full) >= stc_rx.FRAME_HOST_BEATS // 2,
                     "only %d host beat positions measured with the line valid in every cycle" %
                     len(full))
        report.check(not spread, "latency from the first bit differs between frames for %d host "
                     "beat positions" % len(spread))
    return measured


def check_gap_latency(report, model, pairs, out_cycle):
    """Latency of every staircase host beat over the whole run, gaps included.

    A host beat must leave a fixed number of frame beats after the frame beat
    that completes its last block row, plus a number of cycles that depends
    only on its position in the frame. The egress read of its tile row is
    itself a fixed number of frame beats after that completion, so the offset
    is taken either from the completion or from the egress read, the same for
    every position. The offset is not known to the model, so every offset up
    to LATENCY_LIMIT is tried, and the check passes when one of them gives
    every position of the frame, each measured in two frames or more, the
    same number of cycles in each frame."""
    locks = sorted({beat.lock for beat, _ in pairs if beat.mode == "staircase"})
    lock_cycles = [np.array([out.cycle for out in model.beats if out.lock == n], dtype=np.int64)
                   for n in locks]
    first = dict(zip(locks, np.cumsum([0] + [len(c) for c in lock_cycles])))
    length = dict(zip(locks, [len(c) for c in lock_cycles]))
    cycles = np.concatenate(lock_cycles) if lock_cycles else np.zeros(0, dtype=np.int64)
    measured = [(beat.position, first[beat.lock], length[beat.lock], beat.row_beat,
                 beat.egress_beat, int(out_cycle[index]))
                for beat, index in pairs if beat.mode == "staircase" and beat.row_beat >= 0]
    report.check(bool(measured), "no staircase host beat with a completion beat from the model")
    if not measured:
        return
    measured.sort()
    position, base, limit, row_beat, egress_beat, leave = (np.array(column)
                                                           for column in zip(*measured))
    starts = np.flatnonzero(np.diff(np.concatenate([[-1], position])))
    repeated = np.diff(np.concatenate([starts, [len(position)]])) >= 2

    best = None
    wanted = stc_rx.FRAME_HOST_BEATS
    for label, origin in (("the completion of the last block row", row_beat),
                          ("the egress read", egress_beat)):
        for offset in range(stc_rx.LATENCY_LIMIT):
            beat = origin + offset
            inside = beat < limit
            reference = cycles[base + np.minimum(beat, limit - 1)]
            if not inside.any() or (leave[inside] < reference[inside]).any():
                break
            delay = np.where(inside, leave - reference, 0)
            high = np.maximum.reduceat(np.where(inside, delay, -1), starts)
            low = np.minimum.reduceat(np.where(inside, delay, 1 << 40), starts)
            counted = np.add.reduceat(inside.astype(np.int64), starts) >= 2
            if counted.sum() < wanted:
                continue
            moving = np.flatnonzero(counted & (high != low))
            if best is None or len(moving) < len(best[2]):
                best = (label, offset, moving, counted, low, high)
    report.check(best is not None, "no frame beat offset measures %d host beat positions in two "
                 "frames or more" % wanted)
    if best is None:
        return
    label, offset, moving, counted, low, high = best
    print("latency with gaps: %d host beats at %d positions, %d of them in two frames or more; "
          "at %d frame beats after %s %d positions vary, and they leave %d to %d cycles after "
          "that frame beat" % (len(measured), len(starts), int(repeated.sum()), offset, label,
                               len(moving), int(low[counted].min()), int(high[counted].max())))
    examples = ", ".join("position %d %d to %d" % (position[starts[n]], low[n], high[n])
                         for n in moving[:4])
    report.check(not len(moving), "with line gaps no offset in frame beats gives every host beat "
                 "position a fixed latency, %d positions vary at the best offset of %d after %s "
                 "(%s)" % (len(moving), offset, label, examples))


# =============================================================================
# Check
# =============================================================================
def read_results(path="tb_results.txt"):
    snapshots, _, _ = rx_counters.read_results(path)
    drops = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("fifo_drops"):
                drops = int(line.split()[1])
    return snapshots, drops


def predict_all(model, ends):
    """Staircase and braided host beats of every lock, in output order."""
    modes = getattr(model, "lock_modes", ["staircase"] * len(model.locks))
    stc_locks = [n for n, mode in enumerate(modes) if mode == "staircase"]
    brd_locks = [n for n, mode in enumerate(modes) if mode == "braided"]
    expected = stc_rx.predict(model, ends, stc_locks)
    if brd_locks:
        numbers = [n for n, out in enumerate(model.beats) if out.lock in brd_locks]
        proxy = SimpleNamespace(beats=[model.beats[n] for n in numbers])
        for beat in base.predict(proxy, ends):
            expected.append(stc_rx.Expected(0, beat.lock, beat.frame, beat.position, beat.data,
                                             beat.flag, beat.cycle, beat.optional, beat.end,
                                             beat.end_kind, mode="braided"))
        for row in proxy.handovers:
            out = model.beats[numbers[row.beat]]
            model.handovers.append(stc_rx.TileRow(numbers[row.beat], row.ones, row.zeros,
                                                  row.uncorrectable, out.lock, -1, -1))
        model.handovers.sort(key=lambda row: row.beat)
    return stc_rx.number_in_order(expected)


def loopback_source():
    """Transmitted line beats as certain LLRs, and the model line of the
    accepted host beats as the source. The transmitted beats carry the
    injected errors, which yf_tx_check.py compares with the injector model."""
    _, host_cycles, host = read_host_file("host.hex")
    _, line_cycles, line_bits, _ = read_line_file("line.hex")
    frames = -(-len(line_bits) // stc.FRAME_BEATS)
    padded = np.zeros((frames * stc.FRAME_HOST_BEATS, rx.BEAT_W), np.uint8)
    count = min(len(host), len(padded))
    padded[:count] = host[:count]
    bits = stc.StcModel(frames).run(padded)
    return dict(host=padded, bits=bits), line_cycles, rx.clean_llrs(line_bits)


def check(options):
    report = base.Report()
    if options.mode == "loopback":
        source, stimulus_cycles, beats = loopback_source()
    else:
        with np.load("stc_source.npz") as stored:
            source = {key: stored[key] for key in stored.files}
        stimulus_cycles, beats = base.read_line_log("line_rx.log")
    runs = base.read_runs("rx_runs.txt")
    changes = [cycle for kind, cycle in runs if kind == "mode"]
    runs = [(kind, cycle) for kind, cycle in runs if kind != "mode"]
    out_cycle, out_user, out_data = base.read_host_rx("host_rx.hex")
    print("%d host RX beats, %d flagged, %d line beats" % (len(out_cycle), int(out_user.sum()),
                                                          len(stimulus_cycles)))
    report.check(len(stimulus_cycles) > 0, "no line beat driven")

    end = int(max(stimulus_cycles.max(initial=0), out_cycle.max(initial=0),
                  max(c for _, c in runs))) + 2
    stimulus = base.stimulus_from(stimulus_cycles, beats, runs, end)
    config = rx.FramerConfig()
    if options.mode == "mode_change":
        report.check(len(changes) == options.changes, "%d mode changes logged, the test makes "
                     "%d" % (len(changes), options.changes))
        model = stc_rx.ModeFramer(config, changes, options.first_mode == "staircase")
    else:
        report.check(not changes, "mode changes logged in a test without them")
        model = stc_rx.StcFramer(config)
    model.run(stimulus)
    modes = getattr(model, "lock_modes", ["staircase"] * len(model.locks))
    print("model: %s, locks in cycles %s (%s)" % (
        model.counts(), [lock["cycle"] for lock in model.locks], ", ".join(modes)))
    report.check(len(model.locks) > 0, "the model never locks on the driven line")

    frames = []
    for lock, mode in enumerate(modes):
        if mode == "staircase":
            frames.append(stc_lock_frame(model, lock, source["bits"]))
        else:
            frames.append(brd_lock_frame(model, lock, source["brd_bits"]))
        report.check(frames[-1] is not None, "lock %d: no transmitted frame matches its first "
                     "frame" % lock)
    print("transmitted frames of the locks: %s" % frames)

    expected = predict_all(model, base.run_ends(runs))
    print("model: %d host beats complete, %d optional, %d flagged, %d tile rows" % (
        len(expected), sum(beat.optional for beat in expected),
        sum(beat.flag for beat in expected), len(model.handovers)))
    report.check(any(beat.mode == "staircase" for beat in expected),
                 "the model predicts no staircase host beat")

    # host beats in order
    if options.mode == "backpressure":
        pairs, drops = base.match_with_drops(report, expected, out_user, out_data)
        _, counted = read_results()
        report.check(drops > 0, "no host beat was dropped under backpressure")
        report.check(counted == drops, "CNT_FIFO_DROPS reads %s, %d beats were dropped" % (
            counted, drops))
        print("%d host beats dropped, CNT_FIFO_DROPS %s" % (drops, counted))
    else:
        unknown = base.mark_lost_at_end(expected, out_data, out_cycle)
        pairs, skipped = base.match_in_order(report, expected, out_data,
                                             lambda beat: beat.optional or beat.lost)
        base.check_lost_at_end(report, pairs, skipped, unknown)
    base.check_stopped_output(report, runs, out_cycle)

    # data and flags against the model, data against the transmitter
    strict = options.mode not in ("awgn",)
    unflagged_wrong = 0
    compared = {"staircase": 0, "braided": 0}
    for beat, index in pairs:
        where = base.check_beat(report, beat, index, out_cycle, out_data, out_user)
        compared[beat.mode] += 1
        frame = frames[beat.lock]
        if frame is None or out_user[index]:
            continue
        if beat.mode == "staircase":
            sent_index = (frame + beat.frame) * stc_rx.FRAME_HOST_BEATS + beat.position
            host = source["host"]
        else:
            sent_index = (frame + beat.frame) * tx.FRAME_HOST_BEATS + beat.position
            host = source["brd_host"]
        if sent_index < len(host):
            wrong = int((out_data[index] != host[sent_index]).sum())
            unflagged_wrong += int(wrong > 0)
            if strict:
                report.check(wrong == 0, "%s: %d wrong bits without tuser" % (where, wrong))
    print("%d staircase and %d braided host beats compared with the model, %d unflagged beats "
          "differ from the transmitted ones" % (compared["staircase"], compared["braided"],
                                                 unflagged_wrong))
    report.check(compared["staircase"] > 0, "no staircase host beat compared")

    if len(source.get("stalls", [])):
        check_planted(report, model, frames, source["stalls"], pairs, out_user)

    if len(source.get("watch", [])):
        check_watched(report, model, frames, source, pairs, out_user)

    if options.mode not in ("backpressure",):
        measure_latency(report, model, stimulus, stimulus_cycles, pairs, out_cycle,
                        options.mode == "full_rate")
    if options.gap_latency:
        check_gap_latency(report, model, pairs, out_cycle)
    if options.mode != "loopback":
        base.check_bursts(report, model, stimulus_cycles)
    if options.los_end:
        check_los_end(report, model, stimulus_cycles, pairs, out_cycle)

    # counters
    snapshots, _ = read_results()
    if options.counters:
        events = rx_counters.Events(model, expected, out_cycle, out_user, out_data)
        report.check(events.unmatched == 0, "%d host beats received match no predicted beat, "
                     "so the counts of the host output are undecided" % events.unmatched)
        report.check(len(snapshots) >= 2, "the testbench logged %d counter snapshots" %
                     len(snapshots))
        stc_rx.check_snapshots(report, events, snapshots)

    if options.mode == "full_rate":
        check_full_rate(report, stimulus, stimulus_cycles, expected, pairs, snapshots)
    if options.mode == "recovery":
        for beat in options.impairment_beat:
            check_recovery(report, model, stimulus_cycles, pairs, out_cycle, out_user, beat)
    if options.mode == "mode_change":
        check_status(report, model, changes)
        mode = options.first_mode
        for number, change in enumerate(changes):
            following = changes[number + 1] if number + 1 < len(changes) else 1 << 62
            check_mode_change(report, model, expected, pairs, out_cycle, out_user, change,
                              following, mode)
            mode = "braided" if mode == "staircase" else "staircase"

    print("%d checks, %d failed" % (report.checks, report.failures))
    return 0 if report.failures == 0 and report.checks > 0 else 1


def check_planted(report, model, frames, stalls, pairs, out_user):
    """Flags of the model around every planted 4 x 4 pattern, and the host beats
    of those blocks received from the design.

    The four failed column components hold information bits of the block of
    the pattern, so that block is flagged whole, and the block after it flags
    exactly the rows of those four components. Rows 2 to 479 of a block are
    the column components of information columns of the block before, so a
    pattern on them flags that clean block whole too. A pattern on other rows
    leaves it unflagged."""
    first_column = stc.ZERO_ROWS
    last_column = stc.ZERO_ROWS + stc.INFO_COLUMNS - 1
    received = {}
    for beat, index in pairs:
        if beat.mode == "staircase":
            key = (beat.lock, beat.frame * stc_rx.BLOCKS + beat.position // stc_rx.HOST_PER_BLOCK)
            seen = received.setdefault(key, [0, 0, 0])
            seen[0] += 1
            seen[1] += int(out_user[index])
            seen[2] += int(beat.flag)
    modes = getattr(model, "lock_modes", ["staircase"] * len(model.locks))
    for stall in stalls:
        frame, block = int(stall[0]), int(stall[1])
        rows, columns = stall[2:6], stall[6:10]
        found = False
        for lock, first in enumerate(frames):
            if modes[lock] != "staircase" or first is None:
                continue
            number = (frame - first) * stc_rx.BLOCKS + block
            keys = [(lock, number + step) for step in (-1, 0, 1)]
            if number < 1 or not all(key in model.block_flags for key in keys):
                continue
            found = True
            before, own, after = (model.block_flags[key] for key in keys)
            where = "lock %d block %d, pattern in rows %s" % (lock, number, rows.tolist())
            report.check(bool(own.rows.all()) and own.whole,
                         "%s: the model flags %d rows of its block, whole %s, expected the "
                         "whole block" % (where, int(own.rows.sum()), own.whole))
            report.check(set(np.flatnonzero(after.rows)) == set((columns + 2).tolist()) and
                         not after.whole, "%s: the model flags rows %s of the next block%s, "
                         "the failed column components are %s" % (
                             where, np.flatnonzero(after.rows).tolist()[:8],
                             ", whole" if after.whole else "", (columns + 2).tolist()))
            inner = bool(((rows >= first_column) & (rows <= last_column)).any())
            report.check(before.whole == inner and bool(before.rows.all()) == inner,
                         "%s: the block before flags %d rows, whole %s, expected %s" % (
                             where, int(before.rows.sum()), before.whole,
                             "the whole block" if inner else "no whole block"))
            for key, label in zip(keys, ("before", "pattern", "after")):
                seen = received.get(key, [0, 0, 0])
                report.check(seen[0] > 0, "%s: no host beat of the block %s received" % (
                    where, label))
                print("%s, block %s: model flags %d rows%s, %d host beats received, %d flagged "
                      "by the design, %d by the model" % (
                          where, label, int(model.block_flags[key].rows.sum()),
                          " (whole block)" if model.block_flags[key].whole else "",
                          *seen))
        report.check(found, "planted pattern of frame %d block %d lies in no decoded lock" % (
            frame, block))


def check_los_end(report, model, stimulus_cycles, pairs, out_cycle):
    """A staircase lock ended by the LOS timeout in mid-frame while the line
    went on, and host beats of its last frame with output were received, so
    that the latency checks compare that frame with the frames before it."""
    ended = [n for n, lock in enumerate(model.locks) if lock.get("end") == "timeout"]
    report.check(len(ended) == 1, "%d locks end by the LOS timeout, the test makes one" %
                 len(ended))
    if len(ended) != 1:
        return
    lock = ended[0]
    end = model.locks[lock]["end_cycle"]
    frame_beats = [out.frame_beat for out in model.beats if out.lock == lock and out.cycle <= end]
    report.check(bool(frame_beats) and 0 < frame_beats[-1] < stc_rx.FRAME_BEATS - 1,
                 "lock %d does not end in mid-frame, last frame beat %s" % (
                     lock, frame_beats[-1] if frame_beats else None))
    report.check(int(stimulus_cycles.max(initial=0)) > end, "the line ends with the lock, "
                 "not after a LOS in its traffic")
    own = [(beat.frame, int(out_cycle[index])) for beat, index in pairs if beat.lock == lock]
    last = max((frame for frame, _ in own), default=-1)
    count = sum(1 for frame, _ in own if frame == last)
    print("lock %d ends by the LOS timeout in cycle %d at frame beat %s, its last host beat "
          "leaves in cycle %s, %d host beats of its last frame %d with output" % (
              lock, end, frame_beats[-1] if frame_beats else None,
              max((cycle for _, cycle in own), default=None), count, last))
    report.check(last >= 2 and count > 0, "host beats received from frames up to %d of lock %d, "
                 "the test needs a third frame after two whole ones" % (last, lock))


def check_watched(report, model, frames, source, pairs, out_user):
    """Rows that the model leaves in error in a replayed job of make ber-stc.

    The lock must start at the first replayed frame, so that its blocks are
    those of the job. Each watched row must then hold wrong bits in the
    model's decisions, and every host beat holding bits of it must be flagged
    by the model and by the design."""
    lead = int(source["lead"])
    _, first_row, last_row = stc_rx.host_beat_rows()
    locks = [lock for lock, first in enumerate(frames) if first == lead]
    report.check(len(locks) == 1, "no single lock starts at the first replayed frame %d, the "
                 "locks start at frames %s" % (lead, frames))
    if len(locks) != 1:
        return
    lock = locks[0]
    for block, row in source["watch"]:
        frame, position = divmod(int(block), stc_rx.BLOCKS)
        places = [place for place in range(position * stc_rx.HOST_PER_BLOCK,
                                           (position + 1) * stc_rx.HOST_PER_BLOCK)
                  if first_row[place] <= row <= last_row[place]]
        wrong, model_flags, design_flags, received = 0, 0, 0, 0
        for beat, index in pairs:
            if beat.lock != lock or beat.frame != frame or beat.position not in places:
                continue
            sent = source["host"][(lead + frame) * stc_rx.FRAME_HOST_BEATS + beat.position]
            info = (beat.position % stc_rx.HOST_PER_BLOCK) * rx.BEAT_W + np.arange(rx.BEAT_W)
            wrong += int(((beat.data != sent) & (info // stc.INFO_COLUMNS == row)).sum())
            model_flags += beat.flag
            design_flags += int(out_user[index])
            received += 1
        where = "lock %d block %d row %d" % (lock, block, row)
        print("%s: %d host beats received, %d wrong bits of the row in the model's decisions, "
              "%d beats flagged by the model, %d by the design" % (
                  where, received, wrong, model_flags, design_flags))
        report.check(received == len(places), "%s: %d of its %d host beats received" % (
            where, received, len(places)))
        report.check(wrong > 0, "%s: the model leaves the row without an error, so the case "
                     "of make ber-stc is not replayed" % where)
        report.check(model_flags == received and design_flags == received,
                     "%s: of %d host beats %d are flagged by the model and %d by the design" % (
                         where, received, model_flags, design_flags))


def check_full_rate(report, stimulus, stimulus_cycles, expected, pairs, snapshots):
    """One line beat in every cycle, every complete host beat out, no drop."""
    span = int(stimulus_cycles[-1] - stimulus_cycles[0] + 1)
    report.check(span == len(stimulus_cycles), "%d line beats over %d cycles" % (
        len(stimulus_cycles), span))
    required = [beat for beat in expected if not beat.optional]
    received = {beat.order for beat, _ in pairs}
    missing = [beat for beat in required if beat.order not in received]
    report.check(not missing, "%d complete host beats not received at full rate" % len(missing))
    last = snapshots[-2] if len(snapshots) >= 2 else None
    report.check(last is not None, "no counter snapshot logged at the end")
    if last is not None:
        total = sum(s["values"][rx_counters.FIFO_DROPS] for s in snapshots if s["clear"])
        report.check(total == 0, "CNT_FIFO_DROPS counts %d with the host always ready" % total)
    print("full rate: %d line beats in %d cycles, %d host beats received, %d required" % (
        len(stimulus_cycles), span, len(pairs), len(required)))


def check_recovery(report, model, stimulus_cycles, pairs, out_cycle, out_user, impairment_beat):
    """A relock and an unflagged host beat of the new lock within four frames."""
    impairment = int(stimulus_cycles[min(impairment_beat, len(stimulus_cycles) - 1)])
    relocks = [lock["cycle"] for lock in model.locks if lock["cycle"] > impairment]
    first_clean = None
    flagged_between = 0
    for beat, index in pairs:
        if out_cycle[index] <= impairment:
            continue
        if model.locks[beat.lock]["cycle"] > impairment and not out_user[index]:
            first_clean = int(out_cycle[index])
            break
        flagged_between += int(out_user[index])
    limit = stc_rx.RECOVERY_FRAMES * stc_rx.FRAME_BEATS + stc_rx.LATENCY_LIMIT
    report.check(bool(relocks), "no relock after the impairment at line beat %d" % impairment_beat)
    report.check(first_clean is not None and first_clean - impairment <= limit,
                 "clean output resumed %s cycles after the impairment at line beat %d, limit %d" % (
                     None if first_clean is None else first_clean - impairment, impairment_beat,
                     limit))
    if relocks and first_clean is not None:
        print("impairment at line beat %d in cycle %d: relock after %.2f frames, first unflagged "
              "host beat of the new lock after %.2f frames, %d flagged host beats before it" % (
                  impairment_beat, impairment, (relocks[0] - impairment) / stc_rx.FRAME_BEATS,
                  (first_clean - impairment) / stc_rx.FRAME_BEATS, flagged_between))


def check_status(report, model, changes, path="tb_results.txt"):
    """STATUS.RX_LOCKED read before and after every mode change. A reading
    within LOCK_MARGIN cycles of a modelled lock is not decided."""
    readings = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == "status":
                readings.append((int(words[1]), int(words[2], 0)))
    report.check(len(readings) == 2 * len(changes), "%d STATUS readings for %d mode changes" % (
        len(readings), len(changes)))
    for cycle, value in readings:
        if any(abs(cycle - lock["cycle"]) < LOCK_MARGIN for lock in model.locks):
            continue
        locked = rx_mode.locked_at(model, cycle)
        report.check(bool(value & rx_mode.STATUS_RX_LOCKED) == locked,
                     "STATUS 0x%x read in cycle %d, the model is %slocked" % (
                         value, cycle, "" if locked else "un"))


def check_mode_change(report, model, expected, pairs, out_cycle, out_user, change, following,
                      old_mode):
    """The lock of the old mode ends at the change and its complete host beats
    leave, the new mode locks before the next change and decodes, and no host
    beat of the old lock follows one of the new."""
    new_mode = "braided" if old_mode == "staircase" else "staircase"
    ended = [n for n, lock in enumerate(model.locks) if lock.get("end_cycle") == change]
    report.check(len(ended) == 1 and model.locks[ended[0]].get("end") == "mode" and
                 model.lock_modes[ended[0]] == old_mode,
                 "the mode change in cycle %d ends no %s lock of the model" % (change, old_mode))
    after = [n for n, lock in enumerate(model.locks) if change < lock["cycle"] < following]
    report.check(bool(after) and all(model.lock_modes[n] == new_mode for n in after),
                 "locks between the mode change in cycle %d and the next: %s" % (
                     change, [model.lock_modes[n] for n in after]))
    old_locks = set(ended)
    received = {beat.order for beat, _ in pairs}
    kept = [beat for beat in expected if beat.lock in old_locks and not beat.optional]
    report.check(bool(kept), "no complete host beat of the lock ended in cycle %d" % change)
    missing = [beat for beat in kept if beat.order not in received]
    report.check(not missing, "%d complete host beats of the lock ended in cycle %d not "
                 "received" % (len(missing), change))
    first_new = next((index for beat, index in pairs if beat.lock in after), None)
    late = [index for beat, index in pairs if beat.lock in old_locks and
            first_new is not None and index > first_new]
    report.check(not late, "%d host beats of the old lock after the first of the new" % len(late))
    clean = [int(out_cycle[index]) for beat, index in pairs
             if beat.lock in after and not out_user[index]]
    frame_beats = stc_rx.FRAME_BEATS if new_mode == "staircase" else rx.FRAME_BEATS
    limit = stc_rx.RECOVERY_FRAMES * frame_beats + stc_rx.LATENCY_LIMIT
    report.check(bool(clean) and clean[0] - change <= limit,
                 "first unflagged %s host beat %s cycles after the change in cycle %d, limit %d" % (
                     new_mode, clean[0] - change if clean else None, change, limit))
    print("mode change in cycle %d, %s to %s: %d host beats of the old lock received, first "
          "unflagged host beat of the new mode %s cycles after the change" % (
              change, old_mode, new_mode, len(kept) - len(missing),
              clean[0] - change if clean else None))


# =============================================================================
# Model self-test
# =============================================================================
def self_test(options):
    """Model checks that need no simulation: the line of StcLine against the
    transmit model, the planted 4 x 4 pattern against galois, the Chase decoder
    against a plain implementation of its rules, and the egress schedule."""
    rng = np.random.default_rng(options.seed)
    problems = []

    line = stc_rx.StcLine(1, rng)
    if not np.array_equal(line.line_bits(), stc.StcModel(1).run(line.host)):
        problems.append("StcLine differs from the staircase transmit model")

    # four-bit patterns that a decoder without the parity rules miscorrects
    for label, candidates in (("row", np.arange(stc.ROWS, stc.ROWS + stc.INFO_COLUMNS)),
                              ("column", np.arange(stc.ROWS))):
        pick, miss = stc_rx.miscorrecting_positions(rng, candidates)
        word = np.zeros(stc_dec.N, dtype=np.uint8)
        word[pick] = 1
        _, _, fail, _ = stc_dec.decode(word[None])
        full = np.concatenate([np.zeros(stc_dec_galois.SHORTENED, dtype=np.uint8), word])
        decoded, errors = stc_dec_galois.bch().decode(stc_dec_galois.galois.GF2(full),
                                                      output="codeword", errors=True)
        flipped = np.flatnonzero(np.asarray(decoded, dtype=np.uint8) ^ full) - stc_dec_galois.SHORTENED
        print("%s pattern %s: model fail %s, galois BCH decode flips %s (%s errors)" % (
            label, pick.tolist(), bool(fail[0]), flipped.tolist(), errors))
        if not fail[0]:
            problems.append("model decodes the %s four-error pattern" % label)
        if int(errors) != 3 or sorted(flipped.tolist()) != sorted(miss.tolist()):
            problems.append("galois does not miscorrect the %s pattern into %s" % (label, miss))

    # Chase decoder against its rules, with ties, zeros and -16
    words = stc.encode_inner(rng.integers(0, 2, size=(600, stc.HAM_K), dtype=np.uint8))
    llr = np.where(words == 1, -1, 1) * rng.integers(0, 16, size=words.shape)
    llr[:200] = np.where(words[:200] == 1, -1, 1) * rng.integers(0, 4, size=(200, 1))
    llr[200:300] = np.where(words[200:300] == 1, -16, 15)
    flips = rng.integers(0, stc.HAM_N, size=(600, 3))
    for row in range(600):
        llr[row, flips[row, :row % 4]] *= -1
    decided, fail, _ = stc_dec.chase(llr, fixed=True)
    reference = [plain_chase(row) for row in llr]
    differ = sum(not np.array_equal(decided[n], reference[n][0]) or bool(fail[n]) != reference[n][1]
                 for n in range(len(llr)))
    print("Chase decoder: %d of %d words differ from the plain implementation" % (differ, len(llr)))
    if differ:
        problems.append("%d Chase decisions differ from the plain implementation" % differ)
    from yf_model import galois_check
    bad = galois_check.inner_check_words(decided[~fail])
    print("Chase decisions that fail the galois check matrix: %d" % len(bad))
    if bad:
        problems.append("%d Chase decisions are no codeword by galois" % len(bad))

    # egress reads repeat every frame
    egress = stc_rx.egress_beats(4 * stc_rx.BLOCKS)
    moved = [key for key in egress if key[0] + stc_rx.BLOCKS < 4 * stc_rx.BLOCKS and
             egress[(key[0] + stc_rx.BLOCKS, key[1])] - egress[key] != stc_rx.FRAME_BEATS]
    if moved:
        problems.append("%d egress reads do not repeat every frame" % len(moved))

    for problem in problems:
        print("ERROR: %s" % problem)
    print("self-test: %s" % ("PASS" if not problems else "%d problems" % len(problems)))
    return 1 if problems else 0


def plain_chase(llr):
    """The decoding rules of the inner code, one test pattern after another."""
    llr = np.maximum(np.asarray(llr, dtype=np.int64), -15)
    hard = (llr < 0).astype(np.uint8)
    size = np.abs(llr)
    weak = sorted(range(stc.HAM_N), key=lambda b: (size[b], b))[:4]
    columns = stc.inner_columns()
    best = None
    for pattern in range(16):
        word = hard.copy()
        for i in range(4):
            if pattern >> i & 1:
                word[weak[i]] ^= 1
        syndrome = 0
        for b in np.flatnonzero(word):
            syndrome ^= columns[b]
        if syndrome:
            if syndrome not in columns:
                continue
            word[columns.index(syndrome)] ^= 1
        metric = int(size[word != hard].sum())
        if best is None or metric < best[0]:
            best = (metric, word)
    if best is None:
        return hard, True
    return best[1], False


def main():
    parser = argparse.ArgumentParser(description="Staircase receive stimulus and scoreboard.")
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--frames", type=int, default=4)
    gen.add_argument("--beats", type=int, default=0)
    gen.add_argument("--start-beat", type=int, help="beat of the first frame the line starts in")
    gen.add_argument("--noise", type=lambda t: pairs_of(t, (int, float)), nargs="*", default=[],
                     metavar="FRAME:ESN0")
    gen.add_argument("--metric", default="exact", choices=["exact", "maxlog"])
    gen.add_argument("--burst", type=lambda t: pairs_of(t, (int, int, int)), nargs="*",
                     default=[], metavar="FRAME:BLOCK:LENGTH")
    gen.add_argument("--stall", type=stall_of, nargs="*", default=[],
                     metavar="FRAME:BLOCK[:FIRST-LAST]")
    gen.add_argument("--zeros", type=int, nargs="*", default=[])
    gen.add_argument("--ties", type=int, nargs="*", default=[])
    gen.add_argument("--faw-miss", type=int, nargs="*", default=[])
    gen.add_argument("--replay", type=lambda t: pairs_of(t, (float, int, int)),
                     metavar="ESN0:SEED:FRAMES", help="frames of a job of make ber-stc")
    gen.add_argument("--lead", type=int, default=2, help="zero frames ahead of the replay")
    gen.add_argument("--watch", type=lambda t: pairs_of(t, (int, int)), nargs="*", default=[],
                     metavar="BLOCK:ROW", help="replayed row that must leave flagged")
    gen.add_argument("--braided-before", type=int, default=0)
    gen.add_argument("--braided-after", type=int, default=0)
    chk = sub.add_parser("check")
    chk.add_argument("--mode", required=True, choices=MODES)
    chk.add_argument("--counters", action="store_true")
    chk.add_argument("--gap-latency", action="store_true",
                     help="latency of every host beat position with the line gaps")
    chk.add_argument("--los-end", action="store_true",
                     help="a lock ends by the LOS timeout in mid-frame")
    chk.add_argument("--impairment-beat", type=int, nargs="*", default=[])
    chk.add_argument("--first-mode", default="staircase", choices=["staircase", "braided"])
    chk.add_argument("--changes", type=int, default=2, help="mode changes the test makes")
    test = sub.add_parser("self-test")
    test.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    if options.command == "gen":
        return generate(options)
    if options.command == "self-test":
        return self_test(options)
    return check(options)


if __name__ == "__main__":
    sys.exit(main())
