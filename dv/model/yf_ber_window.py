#!/usr/bin/env python3
# =============================================================================
# yf_ber_window.py : braided BER on the exact window schedule
# =============================================================================

import argparse
import math
import os
import sys
import time

# one BLAS thread per worker, set before NumPy loads
os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

from multiprocessing import Pool  # noqa: E402

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from yf_dec import braid, channel, ebch, siso, window  # noqa: E402

TARGET_BER = 1e-4
LIMIT_DB = 0.2
STREAMS = 4
ROWS = 800
WORKERS = 6
STEP_DB = 0.1
MAX_EXTEND = 4

# =============================================================================
# Modes
# =============================================================================
# batches: least and most rounds of one trial per worker; errors: a point
# stops once it has this many and its least rounds
MODES = {
    "quick": dict(points=(13.5, 13.6), batches=(1, 2), errors=200),
    "full": dict(points=(13.0, 13.05, 13.1, 13.15, 13.2, 13.3), batches=(2, 8), errors=2000),
}

# one-slot visibility with every FE column written is the ordered model
SCHEDULES = {
    "exact": {},
    "ordered": dict(soft_visible=1, hard_visible=1, stage3_front_first=0),
}


# =============================================================================
# Unflagged rows
# =============================================================================
def codeword_distance(word, sent):
    """Distance of a word from the sent one, or None if it is no codeword."""
    syndrome, parity = ebch.syndrome(word)
    if syndrome or parity:
        return None
    return int((word != sent).sum())


def explain(core, sent, lane, row, wrong):
    """Evidence of every wrong bit of an unflagged row, and whether all are miscorrections.

    A bit is a miscorrection when the last decodes of both its components
    passed, the back component holds another codeword on its final decisions,
    and the last decode of the front component gave another codeword.
    """
    bits = []
    for bit_row, column in zip(*np.nonzero(wrong)):
        back = braid.component_index(row)[bit_row]
        block_column, front_row = divmod(int(column), braid.B)
        front_block_row = row + braid.SPAN - 2 * block_column
        front = braid.component_index(front_block_row)[front_row]
        back_distance = codeword_distance(core.final[lane, back], sent[lane, back])
        front_distance = codeword_distance(
            core.last_words[lane, braid.SPAN + front_block_row, front_row], sent[lane, front])
        bits.append(dict(
            row=int(bit_row), column=int(column), back=(row, int(bit_row)),
            back_passed=bool(core.last_passed[lane, braid.SPAN + row, bit_row]),
            back_distance=back_distance, front=(front_block_row, front_row),
            front_passed=bool(core.last_passed[lane, braid.SPAN + front_block_row, front_row]),
            front_distance=front_distance))
    miscorrected = all(bit["back_passed"] and bit["front_passed"] and
                       (bit["back_distance"] or 0) > 0 and (bit["front_distance"] or 0) > 0
                       for bit in bits)
    return bits, miscorrected


# =============================================================================
# One trial
# =============================================================================
def trial(esn0_db, engine, scales, seed, schedule):
    """Counts of one trial; bits and noise follow the seed as in yf_dec.sim."""
    rng = np.random.default_rng(seed)
    info = rng.integers(0, 2, size=(STREAMS, 2 * ROWS * braid.B * braid.INFO_COLUMNS),
                        dtype=np.uint8)
    lanes = braid.split_lanes(info)
    coded = braid.encode(lanes)

    llr = channel.lane_llrs(coded, esn0_db, rng)
    if engine.fixed:
        llr = channel.quantise(llr, engine.step)

    final, core = window.decode_lanes(llr.reshape((-1,) + llr.shape[2:]), engine, scales,
                                      **SCHEDULES[schedule])
    final = final.reshape(coded.shape)

    # the first rows see known history and the last miss their partners
    counted = slice(braid.SPAN, ROWS - braid.SPAN)
    errors = final[:, :, counted, :, :braid.INFO_COLUMNS] != lanes[:, :, counted]
    error_rows = errors.any(axis=(3, 4))

    # block rows in error that leave without a fail flag
    flags = core.egress_fail.reshape(coded.shape[:3])[:, :, counted]
    if (flags < 0).any():
        raise RuntimeError("a counted block row did not leave the window")
    missed = error_rows & (flags == 0)

    # sent words in the layout of the window, zero history first
    sent = np.zeros(core.final.shape, dtype=np.uint8)
    sent[:, braid.SPAN * braid.ROW_BITS:] = coded.reshape(core.final.shape[0], -1)

    cases = []
    for stream, lane, row in zip(*np.nonzero(missed)):
        block_row = int(row) + braid.SPAN
        bits, miscorrected = explain(core, sent, 2 * stream + lane, block_row,
                                     errors[stream, lane, row])
        cases.append(dict(seed=seed, stream=int(stream), lane=int(lane), row=block_row,
                          errors=len(bits), bits=bits, miscorrected=miscorrected))
    return dict(bits=errors.size, errors=int(errors.sum()),
                lane_errors=errors.sum(axis=(0, 2, 3, 4)).tolist(),
                rows_in_error=int(error_rows.sum()),
                flagged=int(flags.sum()),
                unflagged_error_rows=sum(not case["miscorrected"] for case in cases),
                miscorrected_rows=sum(case["miscorrected"] for case in cases),
                missed_rows=cases,
                soft_failures=core.stats["soft_failures"],
                soft_decodes=core.stats["soft_decodes"])


def job(arguments):
    variant, esn0_db, seed, scales, schedule = arguments
    engine = siso.Engine()
    if variant == "float":
        engine = engine.floating()
    return trial(esn0_db, engine, scales, seed, schedule)


def seed_of(esn0_db, batch, worker, workers):
    return 1_000_000 + int(round(esn0_db * 100)) * 1000 + batch * workers + worker


# =============================================================================
# Sweep
# =============================================================================
def measure(pool, variant, esn0_db, mode, scales, schedule, workers):
    """Rounds at one point; both variants use the same seeds."""
    total = dict(bits=0, errors=0, lane_errors=[0, 0], rows_in_error=0, flagged=0,
                 unflagged_error_rows=0, miscorrected_rows=0, missed_rows=[], soft_failures=0,
                 soft_decodes=0)
    least, most = mode["batches"]
    for batch in range(most):
        jobs = [(variant, esn0_db, seed_of(esn0_db, batch, worker, workers), scales, schedule)
                for worker in range(workers)]
        for counts in pool.map(job, jobs):
            for key, value in counts.items():
                if key == "lane_errors":
                    total[key] = [a + b for a, b in zip(total[key], value)]
                else:
                    total[key] += value
        if batch + 1 >= least and total["errors"] >= mode["errors"]:
            break
    return total


def crossing(points):
    """Es/N0 where the BER falls through the target, log-linear interpolation."""
    ordered = sorted(points.items())
    for (low_db, low), (high_db, high) in zip(ordered, ordered[1:]):
        if low["errors"] == 0 or high["errors"] == 0:
            continue
        low_ber = low["errors"] / low["bits"]
        high_ber = high["errors"] / high["bits"]
        if low_ber >= TARGET_BER > high_ber:
            fraction = (math.log10(low_ber) - math.log10(TARGET_BER)) / \
                (math.log10(low_ber) - math.log10(high_ber))
            return low_db + fraction * (high_db - low_db)
    return None


def log_point(log, variant, esn0_db, point, seconds):
    log(f"{variant:6s} {esn0_db:6.2f} dB  bits {point['bits']:>11d}  "
        f"errors {point['errors']:>8d} (lanes {point['lane_errors'][0]:>7d} "
        f"{point['lane_errors'][1]:>7d}, rows {point['rows_in_error']:>5d}, "
        f"flagged {point['flagged']:>5d}, miscorrected {point['miscorrected_rows']:>3d}, "
        f"missed {point['unflagged_error_rows']:>3d})  "
        f"BER {point['errors'] / point['bits']:.3e}  "
        f"soft fails {point['soft_failures'] / point['soft_decodes']:.2e}  {seconds:6.1f} s")
    for case in point["missed_rows"]:
        kind = "MISCORRECTED" if case["miscorrected"] else "MISSED"
        log(f"{variant:6s} {esn0_db:6.2f} dB  {kind}: seed {case['seed']} lane pair "
            f"{case['stream']} lane {case['lane']} block row {case['row']}, "
            f"{case['errors']} bit errors without a fail flag")
        for bit in case["bits"]:
            log(f"{variant:6s} {esn0_db:6.2f} dB    row {bit['row']} column {bit['column']}: "
                f"back {bit['back']} {'passed' if bit['back_passed'] else 'FAILED'}, final word "
                f"{describe(bit['back_distance'])}; front {bit['front']} "
                f"{'passed' if bit['front_passed'] else 'FAILED'}, last word "
                f"{describe(bit['front_distance'])}")


def describe(distance):
    if distance is None:
        return "no codeword"
    return f"codeword {distance} bits from the sent one"


def sweep(pool, variant, mode, scales, schedule, workers, log):
    points = {}
    grid = list(mode["points"])
    for _ in range(MAX_EXTEND + 1):
        for esn0_db in grid:
            if esn0_db in points:
                continue
            begin = time.time()
            point = measure(pool, variant, esn0_db, mode, scales, schedule, workers)
            points[esn0_db] = point
            log_point(log, variant, esn0_db, point, time.time() - begin)

        # extend the grid until points with errors bracket the target
        if crossing(points) is not None:
            break
        ordered = sorted(points)
        lowest = points[ordered[0]]
        highest = points[ordered[-1]]
        if lowest["errors"] / lowest["bits"] < TARGET_BER:
            grid = [round(ordered[0] - STEP_DB, 2)]
        elif highest["errors"] == 0:
            grid = [round(ordered[-1] - STEP_DB / 2, 2)]
        elif highest["errors"] / highest["bits"] >= TARGET_BER:
            grid = [round(ordered[-1] + STEP_DB, 2)]
        else:
            break
    return points, crossing(points)


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Braided BER on the window schedule")
    parser.add_argument("--quick", action="store_true",
                        help="few bits, checks the 0.2 dB limit only")
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--points", type=float, nargs="+", help="Es/N0 points in dB")
    parser.add_argument("--scales", type=int, nargs=3, default=braid.DEFAULT_SCALES)
    parser.add_argument("--schedule", choices=sorted(SCHEDULES), default="exact")
    parser.add_argument("--variants", nargs="+", default=["float", "fixed"],
                        choices=["float", "fixed"])
    parser.add_argument("--seed", type=int,
                        help="run the one trial of this seed at the one point given")
    arguments = parser.parse_args()
    if arguments.seed is not None:
        return one_trial(arguments)

    mode_name = "quick" if arguments.quick else "full"
    mode = dict(MODES[mode_name])
    if arguments.points:
        mode["points"] = tuple(arguments.points)
    scales = tuple(arguments.scales)
    begin = time.time()

    def log(text):
        print(text, flush=True)

    engine = siso.Engine()
    log(f"mode {mode_name}, schedule {arguments.schedule}, scales {scales}, "
        f"llr step {engine.step} nat, beta {engine.beta}, {STREAMS} lane pairs of {ROWS} "
        f"block rows per trial, {arguments.workers} workers")

    results = {}
    with Pool(arguments.workers) as pool:
        for variant in arguments.variants:
            results[variant] = sweep(pool, variant, mode, scales, arguments.schedule,
                                     arguments.workers, log)

    log("")
    log(f"{'variant':8s} {'Es/N0 at 1e-4':>14s} {'bits':>12s} {'errors':>8s} "
        f"{'miscorrected':>12s} {'missed':>6s}")
    status = 0
    missed = 0
    for variant, (points, esn0_db) in results.items():
        bits = sum(point["bits"] for point in points.values())
        errors = sum(point["errors"] for point in points.values())
        text = "not bracketed" if esn0_db is None else f"{esn0_db:.3f} dB"

        # unflagged rows in error at the points past the 1e-4 crossing
        above = [point for esn0, point in points.items()
                 if esn0_db is not None and esn0 >= esn0_db]
        variant_missed = sum(point["unflagged_error_rows"] for point in above)
        miscorrected = sum(point["miscorrected_rows"] for point in above)
        missed += variant_missed
        log(f"{variant:8s} {text:>14s} {bits:>12d} {errors:>8d} {miscorrected:>12d} "
            f"{variant_missed:>6d}")
        if esn0_db is None:
            status = 1
    if missed:
        log(f"FAIL: {missed} block rows in error left without a fail flag at or above 1e-4")

    if status:
        log("FAIL: 1e-4 not bracketed")
    elif len(results) < 2:
        log("FAIL: the fixed-point loss needs both variants")
        status = 1
    else:
        loss = results["fixed"][1] - results["float"][1]
        verdict = "PASS" if loss <= LIMIT_DB else "FAIL"
        log(f"fixed-point loss {loss:+.3f} dB, limit {LIMIT_DB} dB: {verdict}")
        status = 0 if loss <= LIMIT_DB and not missed else 1
    log(f"run time {time.time() - begin:.0f} s")
    return status


def one_trial(arguments):
    """One trial of each variant at one point, for a case found by the sweep."""
    if not arguments.points or len(arguments.points) != 1:
        raise SystemExit("--seed needs exactly one point")
    esn0_db = arguments.points[0]
    status = 0
    for variant in arguments.variants:
        begin = time.time()
        counts = job((variant, esn0_db, arguments.seed, tuple(arguments.scales),
                      arguments.schedule))
        log_point(lambda text: print(text, flush=True), variant, esn0_db, counts,
                  time.time() - begin)
        if counts["unflagged_error_rows"]:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
