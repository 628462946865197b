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
which the row is read from D and G, beat 3 of slot R + 104. The other numbers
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
from dataclasses import dataclass

import numpy as np

CASES = ("clean", "corrects", "threshold", "flush", "burst", "overwrite", "relock", "strong")
AUTO_CASES = CASES[:4]
BURST_HALF = 6
BURST_FIRST_ROW = 30
BURST_ROW_STEP = 37
ESN0_DB = dict(corrects=14.0, threshold=13.5, flush=14.0, relock=14.0)
OVERWRITE_FIRST_ROW = 30
OVERWRITE_ROW_STEP = 45
OVERWRITE_MIN_PLACES = 4
OVERWRITE_FIRST_COLUMN = 2
STRONG_SCALES = (31, 31, 31)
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

    if case == "strong":
        return np.where(coded == 0, 15, -15).astype(np.int32)

    if case == "overwrite":
        size = rng.integers(1, 16, coded.shape)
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
# Overwrite case
# =============================================================================
@dataclass(frozen=True)
class Place:
    """Three wrong bits in column `column` of block (row, 0) of one lane."""

    lane: int
    row: int
    column: int
    rows: tuple
    helpers: tuple  # (row in block, column) of the two extra errors of each row


def overwrite_places(coded, stream_rows, rng, window):
    """Candidate places, one every OVERWRITE_ROW_STEP block rows, lanes alternating."""
    places = []
    last = stream_rows - window.SPAN - 2 * OVERWRITE_ROW_STEP // 3
    for number, row in enumerate(range(OVERWRITE_FIRST_ROW, last, OVERWRITE_ROW_STEP)):
        lane = number % 2
        rows = tuple(sorted(int(value) for value in rng.choice(window.B, 3, replace=False)))

        # Helpers sit on 1 bits in block columns 2 to 7, one to a column component.
        # The extrinsic of that component is never below -15, so with a failed
        # row component the +15 channel value gives a sum of at least 0, which
        # converts to 0 and leaves the helper wrong until stage 4 of the column.
        # Block column 1 is avoided because that write lands after stage 5 of the row.
        helpers = []
        taken = set()
        for block_row in rows:
            count = 0
            while count < 2:
                column = int(rng.integers(OVERWRITE_FIRST_COLUMN * window.B, window.N))
                if column % window.B in taken or coded[lane, row, block_row, column] != 1:
                    continue
                taken.add(column % window.B)
                helpers.append((block_row, column))
                count += 1
        places.append(Place(lane, row, int(rng.integers(0, window.B)), rows, tuple(helpers)))
    return places


def plant(llr, coded, places):
    """Full-size wrong LLRs at the column errors and the helpers of every place."""
    llr = llr.copy()
    for place in places:
        bits = [(block_row, place.column) for block_row in place.rows] + list(place.helpers)
        for block_row, column in bits:
            wrong = 15 if coded[place.lane, place.row, block_row, column] else -15
            llr[place.lane, place.row, block_row, column] = wrong
    return llr


def overwrite_problems(model, llr, coded, scales, places):
    """Step the model slot by slot and return {place: reason} for every place that
    does not give the overwrite case."""
    braid, _, siso, window, _ = model
    if not places:
        return {}
    ebch = braid.ebch
    base = window.SPAN * window.ROW_BITS
    core = window.Core(siso.Engine(), scales, window.LANES, coded.shape[1])
    core.llr[:, base:] = llr.reshape(window.LANES, -1)
    truth = np.zeros_like(core.hard)
    truth[:, base:] = coded.reshape(window.LANES, -1)

    # slot lags after row R: its stage 4 write visible, its stage 5 decode, the
    # stage 4 decode of row R + 21 and that decode's write visible
    converted = (window.STAGES - 2) * window.STAGE_LAG + window.HARD_VISIBLE
    final = (window.STAGES - 1) * window.STAGE_LAG
    reread = window.SPAN + (window.STAGES - 2) * window.STAGE_LAG
    landed = reread + window.HARD_VISIBLE
    checks = {}
    for place in places:
        for lag in (converted, final, reread, landed, window.EGRESS_LAG):
            checks.setdefault(place.row + lag, []).append((lag, place))

    problems = {}
    for slot in range(max(checks) + 1):
        # writes due in this slot land before its reads, so slot() finds none left
        core._commit(slot)
        for lag, place in checks.get(slot, []):
            lane = place.lane
            column_bits = [base + (place.row * window.B + block_row) * window.N + place.column
                           for block_row in place.rows]
            wrong = core.hard[lane, column_bits] != truth[lane, column_bits]
            reason = None

            if lag == converted and not wrong.all():
                reason = "soft stages or stage 4 of the row removed a column error"
            elif lag == final:
                index = braid.component_index(place.row)[list(place.rows)]
                ok, corrected = ebch.decode_hard(core.hard[lane, index])
                if not wrong.all() or not ok.all() or \
                        not np.array_equal(corrected, truth[lane, index]):
                    reason = "stage 5 does not correct the three row components"
            elif lag == reread:
                # the back half is the conversion that stage 4 makes in this slot
                index = braid.component_index(place.row + window.SPAN)[[place.column]]
                word = core.hard[lane, index]
                back = index[:, window.N:]
                total = core.llr[lane, back].astype(np.int32) + core.back[lane, back] + \
                    core.front[lane, back]
                word[:, window.N:] = total < 0
                ok, _ = ebch.decode_hard(word)
                errors = np.nonzero(word[0] != truth[lane, index[0]])[0]
                if ok[0] or tuple(int(bit) for bit in errors) != place.rows:
                    reason = "stage 4 of the column component does not read the three errors"
            elif lag == landed and wrong.any():
                reason = "the stage 5 correction of the column is lost"

            if reason and place not in problems:
                problems[place] = reason

        result = core.slot(slot)
        for lag, place in checks.get(slot, []):
            if lag != window.EGRESS_LAG or place in problems:
                continue
            info = coded[place.lane, place.row, :, :window.INFO_COLUMNS].reshape(-1)
            if result["fail"][place.lane] or not np.array_equal(result["info"][place.lane], info):
                problems[place] = "the row leaves flagged or wrong"
    return problems


def overwrite_stream(model, llr, coded, stream_rows, scales, rng):
    """Plant the candidate places, keep those the model confirms and check them again."""
    window = model[3]
    candidates = overwrite_places(coded, stream_rows, rng, window)
    problems = overwrite_problems(model, plant(llr, coded, candidates), coded, scales, candidates)
    places = [place for place in candidates if place not in problems]
    planted = plant(llr, coded, places)
    again = overwrite_problems(model, planted, coded, scales, places)
    return planted, places, list(problems.values()), list(again.values())


# =============================================================================
# Stream
# =============================================================================
def build(case, frames, scales, rng, model):
    braid, channel, siso, window, _ = model
    # The stream ends before the read of the next row, which could not leave.
    last = frames * FRAME_ROWS - 1 + window.EGRESS_SLOTS
    hand_over_beats = min(window.slot_start(last) + window.EGRESS_BEAT + 1 + TAIL_BEATS,
                          window.slot_start(last + 1) + window.EGRESS_BEAT)

    # the transmitter runs on through the flush, so the relock sees real history
    locks = [(0, hand_over_beats)]
    if case in ("flush", "relock"):
        cut = FRAME_BEATS + int(rng.integers(1, FRAME_BEATS))
        locks = [(0, cut), (2 * FRAME_BEATS, hand_over_beats)]
    total_frames = -(-max(first + beats for first, beats in locks) // FRAME_BEATS)

    info = rng.integers(0, 2, (2, total_frames * FRAME_ROWS, 16, braid.INFO_COLUMNS),
                        dtype=np.uint8)
    coded = braid.encode(info)
    llr = lane_llrs(channel, coded, case, rng)
    details = dict(info=info, coded=coded)
    if case == "overwrite":
        llr, places, dropped, failed = overwrite_stream(model, llr, coded, frames * FRAME_ROWS,
                                                       scales, rng)
        details.update(places=places, dropped=dropped, failed=failed)
    streams = [window.frame_beats(llr.reshape(2, -1))] * len(locks)
    errors = int(((llr < 0) != coded.astype(bool)).sum())

    # a restarted transmitter encodes the relock stream from zero history again
    if case == "relock":
        locks[1] = (0, hand_over_beats)
        fresh_info = rng.integers(0, 2, info.shape, dtype=np.uint8)
        fresh_coded = braid.encode(fresh_info)
        fresh_llr = lane_llrs(channel, fresh_coded, case, rng)
        streams[1] = window.frame_beats(fresh_llr.reshape(2, -1))
        details.update(info=fresh_info, coded=fresh_coded, cut=cut)
        errors += int(((fresh_llr < 0) != fresh_coded.astype(bool)).sum())

    events = []
    for number, (first, count) in enumerate(locks):
        if number:
            events.append(("flush",))
        events += [("beat", int(index % FRAME_BEATS == 0), streams[number][index])
                   for index in range(first, first + count)]
    return events, errors, details


def llr_hex(hexio, llr):
    fields = (np.asarray(llr, dtype=np.int64) & ((1 << LLR_W) - 1)).reshape(-1)
    bits = ((fields[:, None] >> np.arange(LLR_W)) & 1).reshape(1, -1)
    return hexio.hex_from_bits(bits)[0]


# =============================================================================
# Case checks
# =============================================================================
def case_problems(case, frames, handovers, decoder, details, window):
    """Checks of the overwrite, relock and strong cases on the model run."""
    problems = []
    lock = [row for row in handovers if row.beat >= details.get("cut", 0)]
    info = details["info"]
    wrong = [row.row for row in lock
             if not np.array_equal(row.info, info[:, row.row].reshape(2, -1))]

    if case == "overwrite":
        places = details["places"]
        for reason in details["dropped"]:
            print("dropped overwrite place: " + reason)
        problems += ["overwrite place checked again: " + reason for reason in details["failed"]]
        if len(places) < OVERWRITE_MIN_PLACES or len({place.lane for place in places}) < 2:
            problems.append(f"only {len(places)} overwrite places confirmed by the model")
        flagged = [row.row for row in handovers if row.fail and row.row >= window.HISTORY_ROWS]
        if wrong or flagged:
            problems.append(f"overwrite stream leaves rows {wrong + flagged} wrong or flagged")
        for place in places:
            print(f"overwrite place: lane {place.lane}, block row {place.row}, column "
                  f"{place.column}, rows {place.rows}, helpers {place.helpers}")

    if case == "relock":
        relocked = [row for row in lock if row.row < window.HISTORY_ROWS]
        if wrong or len(relocked) < window.HISTORY_ROWS:
            problems.append(f"relock from zero history leaves rows {wrong} wrong")
        if not any(row.ones or row.zeros for row in relocked):
            problems.append("relock corrects no bit in rows 0 to 20")

    if case == "strong":
        core = decoder.cores[0]
        stats = core.stats
        used = slice(window.SPAN * window.ROW_BITS,
                     (window.SPAN + frames * FRAME_ROWS) * window.ROW_BITS)
        coded = details["coded"][:, :frames * FRAME_ROWS].reshape(2, -1)
        if stats["soft_failures"] or stats["hard_failures"] or wrong or \
                not np.array_equal(core.hard[:, used], coded) or \
                not np.array_equal(core.final[:, used], coded):
            problems.append("a codeword stream changes or fails in a decode")
    return problems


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
        else STRONG_SCALES if case == "strong" else braid.DEFAULT_SCALES

    events, channel_errors, details = build(case, arguments.frames, scales, rng, model)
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
    if case in ("flush", "relock"):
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
    if case in ("clean", "strong") and \
            (failed or any(row.ones or row.zeros for row in handovers)):
        problems.append("error-free stream flags or corrects a row")
    problems += case_problems(case, arguments.frames, handovers, decoder, details, window)

    corrected = sum(row.ones + row.zeros for row in handovers)
    uncorrectable = sum(row.uncorrectable for row in handovers)
    esn0 = f"{ESN0_DB[case]:.1f} dB" if case in ESN0_DB else \
        "bursts across row boundaries" if case == "burst" else \
        f"{len(details['places'])} overwrite places" if case == "overwrite" else "error-free"
    print(f"case {case} ({esn0}), seed {arguments.seed}, scales {scales}: {beats} beats, "
          f"{len(handovers)} rows, {len(failed)} failed after row 20, {corrected} corrected bits, "
          f"{uncorrectable} failing components, {channel_errors} channel bit errors in the coded "
          f"frames, {time.time() - begin:.1f} s")
    for problem in problems:
        print("ERROR: " + problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
