#!/usr/bin/env python3
# =============================================================================
# yf_ber_stc.py : staircase-mode BER curve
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

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from yf_model import stc_dec_rx  # noqa: E402

TARGET_BER = 1e-4
WORKERS = 2
MISSED_SHOWN = 10

# =============================================================================
# Modes
# =============================================================================
# frames: frames per job, of which the first six and last five blocks are
# not counted; rounds: (least, most) rounds of one job per worker at a
# point; errors: a point stops once it has this many and the least rounds
MODES = {
    "quick": dict(points=(13.7, 13.8, 13.9, 14.0), frames=6, rounds=(1, 1), errors=200),
    "full": dict(points=(13.6, 13.7, 13.75, 13.8, 13.85, 13.9, 13.95, 14.0, 14.1),
                 frames=12, rounds=(2, 8), errors=2000),
}


def job(arguments):
    variant, esn0_db, seed, frames = arguments
    return stc_dec_rx.trial(esn0_db, frames, seed, fixed=(variant == "fixed"))


def seed_of(esn0_db, batch, worker, workers):
    return 2_000_000 + int(round(esn0_db * 100)) * 1000 + batch * workers + worker


def measure(pool, variant, esn0_db, mode, workers):
    """Run rounds at one point; the same seeds serve both variants."""
    total = {}
    least, most = mode["rounds"]
    for batch in range(most):
        jobs = [(variant, esn0_db, seed_of(esn0_db, batch, worker, workers), mode["frames"])
                for worker in range(workers)]
        for counts in pool.map(job, jobs):
            for key, value in counts.items():
                total[key] = total.get(key, type(value)()) + value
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


def main():
    parser = argparse.ArgumentParser(description="Staircase-mode BER curve")
    parser.add_argument("--quick", action="store_true", help="few bits, a few minutes")
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--points", type=float, nargs="+", help="Es/N0 points in dB")
    parser.add_argument("--variants", nargs="+", default=["fixed", "float"],
                        choices=["fixed", "float"])
    arguments = parser.parse_args()

    name = "quick" if arguments.quick else "full"
    mode = dict(MODES[name])
    if arguments.points:
        mode["points"] = tuple(arguments.points)
    begin = time.time()

    def log(text):
        print(text, flush=True)

    log(f"mode {name}, {arguments.workers} workers, {mode['frames']} frames per job, "
        f"llr step {stc_dec_rx.LLR_STEP} nat, exact log-MAP LLRs, window of "
        f"{stc_dec_rx.WINDOW} blocks")
    log("pre: line bits with the wrong sign; inner: staircase bits after the Chase decoder; "
        "post: information bits after the staircase decoder")
    log("rows: rows in error; flagged and missed: rows with a flag and rows in error without "
        "one; whole: blocks flagged whole for a failed column component")
    log("")
    log(f"{'variant':7s} {'Es/N0':>6s} {'pre BER':>9s} {'inner BER':>9s} {'info bits':>11s} "
        f"{'errors':>8s} {'post BER':>9s} {'rows':>6s} {'flagged':>8s} {'missed':>6s} "
        f"{'whole':>5s} {'time':>6s}")

    status = 0
    results = {}
    with Pool(arguments.workers) as pool:
        for variant in arguments.variants:
            points = {}
            for esn0_db in mode["points"]:
                start = time.time()
                point = measure(pool, variant, esn0_db, mode, arguments.workers)
                points[esn0_db] = point
                if point["bits"] == 0:
                    status = 1
                    log(f"{variant:7s} {esn0_db:6.2f} no information bits counted")
                    continue
                post = point["errors"] / point["bits"]
                post_text = f"{post:9.2e}" if point["errors"] else f"<{1 / point['bits']:8.1e}"
                log(f"{variant:7s} {esn0_db:6.2f} {point['pre_errors'] / point['pre_bits']:9.2e} "
                    f"{point['inner_errors'] / point['inner_bits']:9.2e} {point['bits']:11d} "
                    f"{point['errors']:8d} {post_text:>9s} {point['rows_in_error']:6d} "
                    f"{point['flagged']:8d} {point['unflagged_error_rows']:6d} "
                    f"{point['whole_blocks']:5d} {time.time() - start:5.0f}s")

                # A row in error without a flag below the target BER is data
                # corruption that the host cannot see, so the run fails.
                if point["unflagged_error_rows"] and post <= TARGET_BER:
                    status = 1
                    log(f"{variant:7s} {esn0_db:6.2f} FAIL: rows in error without a flag "
                        f"at a post-FEC BER of at most {TARGET_BER:.0e}")
                for case in point["missed"][:MISSED_SHOWN]:
                    log(f"{'':15s}missed {case}")
            results[variant] = crossing(points)

    log("")
    for variant, esn0_db in results.items():
        text = "not bracketed" if esn0_db is None else f"{esn0_db:.3f} dB"
        log(f"{variant:7s} Es/N0 at post-FEC BER {TARGET_BER:.0e}: {text}")
    log(f"run time {time.time() - begin:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
