#!/usr/bin/env python3
# =============================================================================
# yf_tx_check.py : compare captured TX line beats with the model
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from yf_model import tx  # noqa: E402
from yf_model import galois_check  # noqa: E402
from yf_model import inject  # noqa: E402
from yf_model import stc  # noqa: E402
from yf_model.hexio import read_host_file, read_line_file  # noqa: E402


class Report:
    def __init__(self):
        self.checks = 0
        self.failures = 0

    def check(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures += 1
            print("ERROR: %s" % message)
        return condition

    def note(self, message):
        print("  %s" % message)


# =============================================================================
# Bit classes of a frame
# =============================================================================
def bit_classes():
    """Class of every line bit of a frame: 0 FEC, 1 FAW, 2 pad, 3 pilot, 4 unused."""
    classes = np.full((tx.FRAME_BEATS, tx.BEAT_W), 4, dtype=np.uint8)
    data = np.zeros(tx.FRAME_DATA_BITS, dtype=np.uint8)
    data[:tx.FAW_W] = 1
    data[tx.FAW_W:tx.PAD_END] = 2
    classes[:, tx.DATA_POSITIONS] = data.reshape(tx.FRAME_BEATS, tx.DATA_PER_BEAT)
    for symbol in tx.PILOT_SYMBOLS:
        base = tx.SYMBOL_W * symbol
        classes[:, base:base + tx.SYMBOL_W] = 3
    return classes


def stc_bit_classes():
    """Classes of a staircase frame, where the pad is the zero tail of the inner codeword messages."""
    classes = np.full((stc.FRAME_BEATS, tx.BEAT_W), 4, dtype=np.uint8)
    inner = np.zeros((stc.INNER_WORDS, stc.HAM_N), dtype=np.uint8)
    message = np.zeros(stc.INNER_WORDS * stc.HAM_K, dtype=np.uint8)
    message[stc.STAIRCASE_BITS:] = 2
    inner[:, :stc.HAM_K] = message.reshape(stc.INNER_WORDS, stc.HAM_K)
    data = np.zeros(stc.FRAME_DATA_BITS, dtype=np.uint8)
    data[:tx.FAW_W] = 1
    data[stc.FEC_START:] = inner.reshape(-1)
    classes[:, tx.DATA_POSITIONS] = data.reshape(stc.FRAME_BEATS, tx.DATA_PER_BEAT)
    for symbol in tx.PILOT_SYMBOLS:
        base = tx.SYMBOL_W * symbol
        classes[:, base:base + tx.SYMBOL_W] = 3
    return classes


CLASS_NAMES = ("FEC data", "FAW", "pad", "pilot", "spare")


# =============================================================================
# Host beat alignment
# =============================================================================
def align(recovered, known, accepted):
    """Walk the recovered host beats against the accepted ones.

    Returns (sequence, kinds, error) where kinds holds 'host' or 'zero' per
    recovered beat that has captured bits.
    """
    sequence = []
    kinds = []
    next_host = 0
    for index in range(len(recovered)):
        mask = known[index].astype(bool)
        if not mask.any():
            break
        beat = recovered[index]
        if next_host < len(accepted) and np.array_equal(beat[mask], accepted[next_host][mask]):
            sequence.append(accepted[next_host])
            kinds.append("host")
            next_host += 1
        elif not beat[mask].any():
            sequence.append(np.zeros(tx.BEAT_W, dtype=np.uint8))
            kinds.append("zero")
        else:
            return sequence, kinds, "host beat position %d matches neither accepted beat %d nor zero" % (
                index, next_host)
    return sequence, kinds, None


# =============================================================================
# Error injector
# =============================================================================
def injection_periods(number, cycles, entries):
    """Line beat ranges [first, end) of one segment that the injector covers.

    An enable written in access phase a reaches the beats from cycle a + 2 on.
    The injector also restarts at every start of the transmit direction, so
    an enable written before the start covers the segment from its first beat.
    """
    periods = []
    config = None
    first = 0
    for segment, cycle, enable, rate_word, seed_word in entries:
        if segment > number:
            break
        beat = 0 if segment < number else int(np.searchsorted(cycles, cycle + 2))
        if config is not None and segment == number:
            periods.append((first, beat, config))
        config = inject.InjectConfig.from_words(rate_word, seed_word) if enable else None
        first = beat
    if config is not None:
        periods.append((first, len(cycles), config))
    return [period for period in periods if period[1] > period[0]]


def injected(number, cycles, args):
    """Inversions that the model places on the line beats of one segment."""
    mode = getattr(args, "modes", None)
    mode = mode[number] if mode else "braided"
    mask = np.zeros((len(cycles), tx.BEAT_W), dtype=np.uint8)
    periods = injection_periods(number, cycles, args.inject)
    for first, end, config in periods:
        frame_beat = np.arange(first, end) % inject.FRAME_BEATS[mode]
        mask[first:end], _ = inject.flip_mask(config, end - first, frame_beat == 0, mode)
    return mask, [(first, end, config, mode) for first, end, config in periods]


def check_rate(report, number, periods, sent, expected, mask):
    """Inversions on the line against the model and the programmed rate.

    A lane with fixed gaps inverts the same lane bits in beat after beat, which
    can fall on pilots throughout, so the rate is measured on the other lanes.
    Every lane is still compared bit by bit with the model.
    """
    for first, end, config, mode in periods:
        fixed = inject.fixed_lanes(config)
        lanes = [lane for lane in range(inject.LANES) if lane not in fixed]
        if not lanes:
            report.note("injector on beats %d to %d with fixed gaps of %d bits in every lane: "
                        "%d bits inverted, model %d, rate not measured" % (
                            first, end - 1, config.effective_base,
                            int(np.count_nonzero(sent[first:end] != expected[first:end])),
                            int(mask[first:end].sum())))
            continue
        columns = inject.lane_columns(lanes)
        if fixed:
            report.note("lanes %s with fixed gaps of %d bits left out of the rate: %d bits "
                        "inverted, model %d" % (
                            fixed, config.effective_base,
                            int(np.count_nonzero((sent[first:end] != expected[first:end])[:, ~columns])),
                            int(mask[first:end][:, ~columns].sum())))
        frame_beat = np.arange(first, end) % inject.FRAME_BEATS[mode]
        bits = inject.eligible_bits(end - first, frame_beat == 0, mode, lanes)
        seen = int(np.count_nonzero((sent[first:end] != expected[first:end])[:, columns]))
        mean, bound = inject.rate_bound(config, bits)
        report.note("injector on beats %d to %d at rate %.3g: %d bits inverted, model %d, "
                    "%.1f expected, measured rate %.3g" % (
                        first, end - 1, config.rate, seen, int(mask[first:end][:, columns].sum()),
                        mean, seen / bits))
        report.check(abs(seen - mean) <= bound, "segment %d: %d inversions over %d bits, "
                     "%.1f +- %.1f expected at rate %.3g" % (number, seen, bits, mean, bound,
                                                            config.rate))


# =============================================================================
# One segment
# =============================================================================
def check_segment(report, number, cycles, line, pilot, accepted, args):
    mode = args.modes[number]
    model = stc if mode == "staircase" else tx
    print("segment %d: %s, %d line beats, %d accepted host beats" % (number, mode, len(line), len(accepted)))
    frames = len(line) / model.FRAME_BEATS
    report.note("%.2f frames captured" % frames)
    sent = line
    mask, periods = injected(number, cycles, args)
    line = line ^ mask

    if not report.check(len(line) > 0, "segment %d has no line beats" % number):
        return 0
    report.check(bool(np.all(np.diff(cycles) == 1)), "segment %d: line beats are not in consecutive cycles" % number)
    report.check(bool(np.all(pilot == tx.PILOT_MASK_BITS)), "segment %d: pilot mask differs from symbols 0, 32, 64, 96" % number)

    recovered, known = model.host_from_line(line)
    sequence, kinds, error = align(recovered, known, accepted)
    report.check(error is None, "segment %d: %s" % (number, error))

    leading = 0
    while leading < len(kinds) and kinds[leading] == "zero":
        leading += 1
    inserted = [i for i, kind in enumerate(kinds) if kind == "zero" and i >= leading]
    consumed = kinds.count("host")
    report.note("%d leading zero beats, %d zero beats after the first host beat, %d host beats on the line"
                % (leading, len(inserted), consumed))
    if inserted:
        report.note("zero beats at host positions %s" % _ranges(inserted))
    if args.no_underruns:
        report.check(not inserted, "segment %d: zero beats after the first host beat" % number)
    report.check(consumed > 0 or not len(accepted), "segment %d: no accepted host beat reached the line" % number)
    if number == args.final_segment:
        backlog = len(accepted) - consumed
        report.note("%d accepted host beats not yet on the line at the end" % backlog)
        report.check(backlog < model.FRAME_HOST_BEATS, "segment %d: %d accepted beats behind the line" % (number, backlog))

    # line against the model
    fill = list(accepted[consumed:]) if len(accepted) > consumed else []
    host = np.array(sequence + fill, dtype=np.uint8).reshape(-1, tx.BEAT_W)
    expected = model.model_line(host, len(line))
    diff = expected != line
    check_rate(report, number, periods, sent, expected, mask)
    frame_classes = stc_bit_classes() if mode == "staircase" else bit_classes()
    classes = np.tile(frame_classes, (-(-len(line) // model.FRAME_BEATS), 1))[:len(line)]
    for code, name in enumerate(CLASS_NAMES):
        count = int(np.count_nonzero(diff & (classes == code)))
        report.check(count == 0, "segment %d: %d %s bits differ from the model" % (number, count, name))
    bad_beats = np.flatnonzero(diff.any(axis=1))
    if len(bad_beats):
        first = int(bad_beats[0])
        report.note("first differing beat %d (frame %d beat %d, cycle %d), %d beats differ"
                    % (first, first // model.FRAME_BEATS, first % model.FRAME_BEATS, cycles[first], len(bad_beats)))

    if mode == "staircase":
        check_staircase_codes(report, number, line, args)
        return len(inserted)

    # parity of every complete component, with galois
    array, complete = tx.lane_arrays_from_line(line)
    words, labels = galois_check.components_from_array(array, complete)
    bad = galois_check.check_components(words)
    report.note("%d complete components checked with galois" % len(words))
    if args.min_frames and number == args.final_segment:
        needed = args.min_frames * tx.BLOCK_ROWS_PER_FRAME * tx.B * tx.LANES
        report.check(len(words) >= needed, "segment %d: %d complete components, %d needed" % (number, len(words), needed))
    report.check(not bad, "segment %d: %d components fail the parity check, first %s"
                 % (number, len(bad), [labels[i] for i in bad[:4]]))
    return len(inserted)


def check_staircase_codes(report, number, line, args):
    """Every complete staircase component and inner codeword of the line, with galois."""
    blocks, complete, _ = stc.blocks_from_line(line)
    words, labels = galois_check.stc_components_from_blocks(blocks, complete)
    bad = galois_check.stc_check_components(words)
    report.note("%d complete staircase components of %d complete blocks checked with galois"
                % (len(words), int(complete.sum())))

    inner, masks = stc.inner_words_from_line(line)
    inner = inner.reshape(-1, stc.HAM_N)
    captured = masks.reshape(-1, stc.HAM_N).all(axis=1)
    bad_inner = galois_check.inner_check_words(inner[captured])
    report.note("%d complete inner codewords checked with galois" % int(captured.sum()))

    if args.min_frames and number == args.final_segment:
        needed = args.min_frames * stc.BLOCKS_PER_FRAME * stc.ROWS
        report.check(len(words) >= needed, "segment %d: %d complete staircase components, %d needed"
                     % (number, len(words), needed))
        needed = args.min_frames * stc.INNER_WORDS
        report.check(captured.sum() >= needed, "segment %d: %d complete inner codewords, %d needed"
                     % (number, int(captured.sum()), needed))
    report.check(not bad, "segment %d: %d staircase components fail the parity check, first (block, row) %s"
                 % (number, len(bad), [labels[i] for i in bad[:4]]))
    report.check(not bad_inner, "segment %d: %d inner codewords have a nonzero syndrome, first %s"
                 % (number, len(bad_inner), np.flatnonzero(captured)[bad_inner[:4]].tolist()))


def _ranges(values):
    parts = []
    start = prev = values[0]
    for value in values[1:] + [None]:
        if value is not None and value == prev + 1:
            prev = value
            continue
        parts.append("%d" % start if start == prev else "%d-%d" % (start, prev))
        if value is not None:
            start = prev = value
    return ", ".join(parts)


# =============================================================================
# Testbench results
# =============================================================================
def read_results(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words:
                entries.append(words)
    return entries


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--line", default="line.hex", help="line beats written by the testbench")
    parser.add_argument("--host", default="host.hex", help="accepted host beats written by the testbench")
    parser.add_argument("--results", default="tb_results.txt", help="counter readings written by the testbench")
    parser.add_argument("--counter-readings", type=int, default=0, help="CNT_TX_UNDERRUNS readings expected")
    parser.add_argument("--segments", type=int, required=True, help="number of transmit starts expected")
    parser.add_argument("--min-frames", type=int, default=0, help="complete frames needed in the last segment")
    parser.add_argument("--no-underruns", action="store_true", help="only leading zero beats are allowed")
    parser.add_argument("--self-test", action="store_true", help="also check the encoder against galois")
    parser.add_argument("--modes", nargs="+", choices=("braided", "staircase"),
                        help="mode of each segment (default braided)")
    args = parser.parse_args()
    args.final_segment = args.segments - 1
    args.modes = args.modes or ["braided"] * args.segments
    if len(args.modes) != args.segments:
        parser.error("--modes names %d segments, --segments is %d" % (len(args.modes), args.segments))

    report = Report()
    if args.self_test:
        report.check(galois_check.check_encoder() == 0, "model encoder differs from galois")
        if "staircase" in args.modes:
            report.check(galois_check.check_stc_encoder() == 0, "model staircase or inner encoder differs from galois")

    line_segment, line_cycle, line_data, line_pilot = read_line_file(args.line)
    host_segment, _, host_data = read_host_file(args.host)
    segments = sorted(set(line_segment.tolist()))
    report.check(segments == list(range(args.segments)),
                 "line beats in segments %s, expected 0 to %d" % (segments, args.final_segment))

    args.inject = [tuple(int(word) for word in words[1:6])
                   for words in read_results(args.results) if words[0] == "inject"]
    inserted = {}
    for number in range(args.segments):
        pick = line_segment == number
        inserted[number] = check_segment(report, number, line_cycle[pick], line_data[pick], line_pilot[pick],
                                         host_data[host_segment == number], args)

    readings = 0
    for words in read_results(args.results):
        if words[0] == "underruns":
            readings += 1
            first, last, value = int(words[1]), int(words[2]), int(words[3])
            expected = sum(inserted.get(n, 0) for n in range(first, last + 1))
            report.check(value == expected, "CNT_TX_UNDERRUNS read %d, the line of segments %d to %d holds %d"
                         % (value, first, last, expected))
            report.note("CNT_TX_UNDERRUNS %d, expected %d" % (value, expected))

    report.check(readings == args.counter_readings, "%d CNT_TX_UNDERRUNS readings in %s, %d expected"
                 % (readings, args.results, args.counter_readings))

    print("%d checks, %d failed" % (report.checks, report.failures))
    if report.checks == 0 or report.failures:
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
