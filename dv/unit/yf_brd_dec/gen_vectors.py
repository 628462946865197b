#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : braided decoder stimulus and expected row hand-overs
# =============================================================================
"""Write the stimulus and expected files that tb_yf_brd_dec reads.

brd_dec_stimulus.txt holds one record a line, in stream order:

  scale V1 V2 V3    EXT_SCALE values of stages 1 to 3, decimal, first line only
  beat F LLR        one frame beat: F is o_beat_first (0 or 1), LLR is the
                    brd_lane_llr_t value in hex, 1240 digits, most significant
                    first, so o_lane_llr[l][j] is bits 5*(496*l + j) + 4 .. +0
  flush             a one-cycle flush pulse between two beats

brd_dec_expected.txt holds one line per row hand-over, in order:

  BEAT FIRST FAIL ONES ZEROS UNCORRECTABLE INFO

BEAT is the index of the beat record (from 0, flush records not counted) in
which the row is read from FIN, beat 12 of slot R + 101. The other numbers
are decimal and are the expected o_row_first, o_row_fail, o_row_ones,
o_row_zeros and o_row_uncorrectable. INFO is the brd_row_info_t value in
hex, 888 digits, most significant first. Expected values come from the
exact-schedule model yf_dec.window.
"""

import argparse
import os
import pathlib
import sys
import time

import numpy as np

CASES = ("clean", "corrects", "threshold", "flush", "burst")
AUTO_CASES = CASES[:4]
BURST_HALF = 6
BURST_FIRST_ROW = 30
BURST_ROW_STEP = 37
ESN0_DB = dict(corrects=14.0, threshold=13.5, flush=14.0)
FRAME_BEATS = 1190
FRAME_ROWS = 288
TAIL_BEATS = 4
LLR_STEP = 0.5
LLR_W = 5
STIMULUS = "brd_dec_stimulus.txt"
EXPECTED = "brd_dec_expected.txt"


# =============================================================================
# Model
# =============================================================================
def load_model():
    root = pathlib.Path(os.environ.get("YF_ROOT", pathlib.Path(__file__).resolve().parents[3]))
    sys.path.insert(0, str(root / "dv" / "model"))
    from yf_dec import braid, channel, siso, window  # noqa: E402
    from yf_model import hexio  # noqa: E402

    return braid, channel, siso, window, hexio


# =============================================================================
# Channel
# =============================================================================
def lane_llrs(channel, coded, case, rng):
    """Five-bit lane LLRs [lane, R, r, 128] of a coded stream."""
    if case == "clean":
        # right sign, random size, zero only on 0 bits
        size = rng.integers(0, 16, coded.shape)
        size = np.where(coded == 1, np.maximum(size, 1), size)
        return np.where(coded == 0, size, -size).astype(np.int32)

    if case == "burst":
        # confident LLRs with bursts of wrong signs across block-row boundaries
        size = rng.integers(4, 16, coded.shape)
        llr = np.where(coded == 0, size, -size).astype(np.int32)
        for row in range(BURST_FIRST_ROW, coded.shape[1] - 1, BURST_ROW_STEP):
            llr[:, row, -1, -BURST_HALF:] *= -1
            llr[:, row + 1, 0, :BURST_HALF] *= -1
        return llr

    esn0_db = ESN0_DB[case]
    received = channel.transmit(coded[0], coded[1], esn0_db, rng)
    llr = np.stack([channel.quantise(value, LLR_STEP) for value in channel.llr(received, esn0_db)])
    if case == "threshold":
        # half of the -15 values sent as -16, which the decoder reads as -15
        llr = np.where((llr == -15) & (rng.random(llr.shape) < 0.5), -16, llr)
    return llr


# =============================================================================
# Stream
# =============================================================================
def build(case, frames, rng, model):
    braid, channel, siso, window, _ = model
    hand_over_beats = window.slot_start(frames * FRAME_ROWS - 1 + window.EGRESS_LAG) + \
        window.EGRESS_BEAT + 1 + TAIL_BEATS

    # the transmitter runs on through the flush, so the relock sees real history
    locks = [(0, hand_over_beats)]
    if case == "flush":
        cut = FRAME_BEATS + int(rng.integers(1, FRAME_BEATS))
        locks = [(0, cut), (2 * FRAME_BEATS, hand_over_beats)]
    total_frames = -(-max(first + beats for first, beats in locks) // FRAME_BEATS)

    info = rng.integers(0, 2, (2, total_frames * FRAME_ROWS, 16, braid.INFO_COLUMNS),
                        dtype=np.uint8)
    coded = braid.encode(info)
    llr = lane_llrs(channel, coded, case, rng)
    beats = window.frame_beats(llr.reshape(2, -1))

    events = []
    for number, (first, count) in enumerate(locks):
        if number:
            events.append(("flush",))
        events += [("beat", int(index % FRAME_BEATS == 0), beats[index])
                   for index in range(first, first + count)]
    errors = int(((llr < 0) != coded.astype(bool)).sum())
    return events, errors


def llr_hex(hexio, llr):
    fields = (np.asarray(llr, dtype=np.int64) & ((1 << LLR_W) - 1)).reshape(-1)
    bits = ((fields[:, None] >> np.arange(LLR_W)) & 1).reshape(1, -1)
    return hexio.hex_from_bits(bits)[0]


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Braided decoder vectors")
    parser.add_argument("--out", default=".")
    parser.add_argument("--seed", type=int, default=int(os.environ.get("YF_SEED", "1")))
    parser.add_argument("--case", choices=CASES + ("auto",), default="auto",
                        help="auto picks clean, corrects, threshold, flush for seeds 1, 2, 3, 4")
    parser.add_argument("--frames", type=int, default=2, help="frames handed over per lock")
    arguments = parser.parse_args()
    begin = time.time()

    model = load_model()
    braid, _, siso, window, hexio = model
    case = AUTO_CASES[(arguments.seed - 1) % len(AUTO_CASES)] if arguments.case == "auto" \
        else arguments.case
    rng = np.random.default_rng(arguments.seed)
    scales = tuple(int(value) for value in rng.integers(0, 32, 3)) if case == "clean" \
        else braid.DEFAULT_SCALES

    events, channel_errors = build(case, arguments.frames, rng, model)
    decoder = window.Window(siso.Engine(), scales)
    handovers = decoder.run(events)

    out = pathlib.Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / STIMULUS, "w") as handle:
        handle.write("scale %d %d %d\n" % scales)
        for event in events:
            if event[0] == "flush":
                handle.write("flush\n")
            else:
                handle.write(f"beat {event[1]} {llr_hex(hexio, event[2])}\n")
    with open(out / EXPECTED, "w") as handle:
        for row in handovers:
            info = hexio.hex_from_bits(row.info.reshape(1, -1))[0]
            handle.write(f"{row.beat} {int(row.first)} {int(row.fail)} {row.ones} {row.zeros} "
                         f"{row.uncorrectable} {info}\n")

    # every lock must hand over its rows, and an error-free stream flags history only
    beats = sum(1 for event in events if event[0] == "beat")
    locks = [[row.row for row in handovers]]
    if case == "flush":
        cut = next(index for index, event in enumerate(events) if event[0] == "flush")
        locks = [[row.row for row in handovers if row.beat < cut],
                 [row.row for row in handovers if row.beat >= cut]]
    problems = []
    for rows in locks:
        if rows != list(range(len(rows))):
            problems.append("rows of a lock not handed over in order from 0")
    if len(locks[-1]) < arguments.frames * FRAME_ROWS:
        problems.append(f"last lock hands over {len(locks[-1])} rows only")
    failed = [row.row for row in handovers if row.fail and row.row >= window.HISTORY_ROWS]
    if case == "clean" and (failed or any(row.ones or row.zeros for row in handovers)):
        problems.append("error-free stream flags or corrects a row")

    corrected = sum(row.ones + row.zeros for row in handovers)
    uncorrectable = sum(row.uncorrectable for row in handovers)
    esn0 = f"{ESN0_DB[case]:.1f} dB" if case in ESN0_DB else \
        "bursts across row boundaries" if case == "burst" else "error-free"
    print(f"case {case} ({esn0}), seed {arguments.seed}, scales {scales}: {beats} beats, "
          f"{len(handovers)} rows, {len(failed)} failed after row 20, {corrected} corrected bits, "
          f"{uncorrectable} failing components, {channel_errors} channel bit errors in the coded "
          f"frames, {time.time() - begin:.1f} s")
    for problem in problems:
        print("ERROR: " + problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
