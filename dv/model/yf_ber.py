#!/usr/bin/env python3
# =============================================================================
# yf_ber.py : braided-mode BER study, fixed versus floating point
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

from yf_dec import braid, siso, sim  # noqa: E402

TARGET_BER = 1e-4
LIMIT_DB = 0.2
STREAMS = 4
ROWS = 800
WORKERS = 6

# =============================================================================
# Modes
# =============================================================================
# points: first Es/N0 grid; batches: (least, most) rounds of one job per worker
# at a point; errors: a point stops once it has this many and the least rounds
MODES = {
    "quick": dict(points=(13.0, 13.05, 13.1), batches=(1, 2), errors=200),
    "full": dict(points=(12.95, 13.0, 13.05, 13.1), batches=(2, 6), errors=2000),
}
STEP_DB = 0.05
MAX_EXTEND = 4


def job(arguments):
    variant, esn0_db, seed, scales, settings, bounded = arguments
    engine = siso.Engine(**settings)
    if variant == "float":
        engine = engine.floating(bounded)
    counts, decoder = sim.trial(esn0_db, engine, scales, STREAMS, ROWS, seed)
    counts.update(soft_failures=decoder.soft_failures, soft_decodes=decoder.soft_decodes)
    return counts


def seed_of(esn0_db, batch, worker):
    return 1_000_000 + int(round(esn0_db * 100)) * 1000 + batch * WORKERS + worker


def measure(pool, variant, esn0_db, mode, scales, settings, bounded):
    """Run rounds at one point; the same seeds serve both variants."""
    total = dict(bits=0, errors=0, lane_errors=[0, 0], rows_in_error=0,
                 soft_failures=0, soft_decodes=0)
    least, most = mode["batches"]
    for batch in range(most):
        jobs = [(variant, esn0_db, seed_of(esn0_db, batch, worker), scales, settings, bounded)
                for worker in range(WORKERS)]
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


def sweep(pool, variant, mode, scales, settings, bounded, log):
    points = {}
    grid = list(mode["points"])
    for _ in range(MAX_EXTEND + 1):
        for esn0_db in grid:
            if esn0_db in points:
                continue
            start = time.time()
            points[esn0_db] = measure(pool, variant, esn0_db, mode, scales, settings, bounded)
            point = points[esn0_db]
            log(f"{variant:6s} {esn0_db:6.2f} dB  bits {point['bits']:>11d}  "
                f"errors {point['errors']:>8d} (lanes {point['lane_errors'][0]:>7d} "
                f"{point['lane_errors'][1]:>7d}, rows {point['rows_in_error']:>5d})  "
                f"BER {point['errors'] / point['bits']:.3e}  "
                f"soft fails {point['soft_failures'] / point['soft_decodes']:.2e}  "
                f"{time.time() - start:6.1f} s")

        # extend the grid until the target is bracketed by points with errors
        if crossing(points) is not None:
            break
        ordered = sorted(points)
        lowest = points[ordered[0]]
        highest = points[ordered[-1]]
        if lowest["errors"] / lowest["bits"] < TARGET_BER:
            grid = [round(ordered[0] - STEP_DB, 2)]
        elif highest["errors"] == 0 or highest["errors"] / highest["bits"] >= TARGET_BER:
            grid = [round(ordered[-1] + STEP_DB, 2)] if highest["errors"] else \
                [round(ordered[-1] - STEP_DB / 2, 2)]
        else:
            break
    return points, crossing(points)


def main():
    parser = argparse.ArgumentParser(description="Braided-mode BER, fixed versus floating point")
    parser.add_argument("--quick", action="store_true", help="few bits, checks the 0.2 dB limit only")
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--scales", type=int, nargs=3, default=braid.DEFAULT_SCALES)
    parser.add_argument("--beta", type=int, default=siso.Engine.beta)
    parser.add_argument("--fail-value", type=int, default=siso.Engine.fail_value)
    parser.add_argument("--step", type=float, default=siso.Engine.step, help="LLR step in nats")
    parser.add_argument("--sum-max", type=int, default=siso.Engine.sum_max,
                        help="saturation of the soft input")
    parser.add_argument("--ext-max", type=int, default=siso.Engine.ext_max,
                        help="saturation of the extrinsic")
    parser.add_argument("--variants", nargs="+", default=["float", "fixed"],
                        choices=["float", "fixed"])
    parser.add_argument("--float-unbounded", action="store_true",
                        help="floating point without the two saturations")
    arguments = parser.parse_args()
    settings = dict(beta=arguments.beta, fail_value=arguments.fail_value, step=arguments.step,
                    sum_max=arguments.sum_max, ext_max=arguments.ext_max)

    mode = MODES["quick" if arguments.quick else "full"]
    scales = tuple(arguments.scales)
    begin = time.time()

    def log(text):
        print(text, flush=True)

    engine = siso.Engine(**settings)
    log(f"mode {'quick' if arguments.quick else 'full'}, scales {scales}, "
        f"llr step {engine.step} nat, beta {engine.beta}, fail value {engine.fail_value}, "
        f"soft input +-{engine.sum_max}, extrinsic +-{engine.ext_max}, "
        f"float {'unbounded' if arguments.float_unbounded else 'bounded'}, exact log-MAP LLRs")
    log("errors are split into lane 0 and lane 1, each with half sign and half amplitude bits; "
        "rows counts block rows of a lane with at least one error")

    results = {}
    with Pool(arguments.workers) as pool:
        for variant in arguments.variants:
            points, esn0_db = sweep(pool, variant, mode, scales, settings,
                                    not arguments.float_unbounded, log)
            results[variant] = (points, esn0_db)

    log("")
    log(f"{'variant':8s} {'Es/N0 at 1e-4':>14s} {'bits':>12s} {'errors':>8s}")
    status = 0
    for variant, (points, esn0_db) in results.items():
        bits = sum(point["bits"] for point in points.values())
        errors = sum(point["errors"] for point in points.values())
        text = "not bracketed" if esn0_db is None else f"{esn0_db:.3f} dB"
        log(f"{variant:8s} {text:>14s} {bits:>12d} {errors:>8d}")
        if esn0_db is None:
            status = 1

    if status == 0 and len(results) < 2:
        log("no fixed-point loss: one variant only")
        status = 1
    elif status == 0:
        loss = results["fixed"][1] - results["float"][1]
        verdict = "PASS" if loss <= LIMIT_DB else "FAIL"
        log(f"fixed-point loss {loss:+.3f} dB, limit {LIMIT_DB} dB: {verdict}")
        status = 0 if loss <= LIMIT_DB else 1
    else:
        log("FAIL: 1e-4 not bracketed")
    log(f"run time {time.time() - begin:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
