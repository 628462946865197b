#!/usr/bin/env python3
# =============================================================================
# yf_ber_gang.py : BER of the 800G pair against single instances
# =============================================================================

import argparse
import os
import sys
import time

# one BLAS thread per worker, set before NumPy loads
os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

from multiprocessing import Pool  # noqa: E402

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from yf_dec import braid, channel, siso, window  # noqa: E402
from yf_model import gang, tx  # noqa: E402

STREAMS = 2
ROWS = 800
HEAD_ROWS = 120
TAIL_ROWS = 3 * braid.SPAN
WORKERS = 2
TRIALS = 6
POINTS = (13.5, 13.6, 13.7, 13.8)
OFFSET_DB = 1.0

# decoder inputs of a trial, in the order of the lanes given to the window
CASES = ("pair_p", "pair_s", "alone_p", "alone_s")


# =============================================================================
# Exchange in array terms
# =============================================================================
def partner_columns():
    """Lane array bits that travel on the partner's line, (lane, 16, 128).

    Taken from the line mask of the pair model. The exchange repeats with
    every block row, which the check below confirms.
    """
    array, _ = tx.lane_arrays_from_line(gang.LINE_MASK.astype(np.uint8))
    if not np.all(array == array[:1, :1]):
        raise RuntimeError("the exchange differs between block rows or lanes")
    return array[:, 0].astype(bool)


def check_share():
    share = gang.component_line_share(frames=2)
    values = np.unique(share)
    print("bits of a component on the partner's line: %s over %d components" % (
        values.tolist(), share.size), flush=True)
    return values.tolist() == [128]


# =============================================================================
# One trial
# =============================================================================
def line_llrs(coded, esn0, noise):
    """Exact LLRs of lane rows [lane, R, r, c] sent with the given unit noise
    and Es/N0 per dimension, both of shape [R, r, c]."""
    odd = (np.arange(tx.N) & 1).astype(bool)
    sign = np.where(odd, coded[1], coded[0])
    amplitude = np.where(odd, coded[0], coded[1])
    llr = np.zeros((2,) + sign.shape)
    for value in np.unique(esn0):
        here = esn0 == value
        received = channel.level(sign[here], amplitude[here]) + \
            channel.noise_sigma(value) * noise[here]
        sign_llr, amplitude_llr = channel.llr(received, value)
        llr[0][here] = np.where(odd[np.nonzero(here)[-1]], amplitude_llr, sign_llr)
        llr[1][here] = np.where(odd[np.nonzero(here)[-1]], sign_llr, amplitude_llr)
    return llr


def trial(arguments):
    esn0_p, variant, seed = arguments
    rng = np.random.default_rng(seed)
    engine = siso.Engine()
    if variant == "float":
        engine = engine.floating()
    partner = partner_columns()[0]
    esn0 = {"p": esn0_p, "s": esn0_p - OFFSET_DB}

    inputs, sent = [], []
    for _ in range(STREAMS):
        info = rng.integers(0, 2, size=(2, 2 * ROWS * braid.B * braid.INFO_COLUMNS), dtype=np.uint8)
        lanes = braid.split_lanes(info)
        coded = braid.encode(lanes)
        noise = {line: rng.standard_normal((ROWS, braid.B, braid.N)) for line in ("p", "s")}
        level = {line: np.full((ROWS, braid.B, braid.N), esn0[line]) for line in ("p", "s")}

        # same noise on the same line position in the pair and alone
        for code, own, other in ((0, "p", "s"), (1, "s", "p")):
            mixed = np.where(partner, noise[other], noise[own])
            mixed_level = np.where(partner, level[other], level[own])
            inputs.append(line_llrs(coded[code], mixed_level, mixed))
        for code, own in ((0, "p"), (1, "s")):
            inputs.append(line_llrs(coded[code], level[own], noise[own]))
        sent.append(lanes)

    llr = np.concatenate(inputs)
    if engine.fixed:
        llr = channel.quantise(llr, engine.step)
    final, _ = window.decode_lanes(llr, engine)
    final = final.reshape(STREAMS, len(CASES), 2, ROWS, braid.B, braid.N)

    counted = slice(HEAD_ROWS, ROWS - TAIL_ROWS)
    result = {case: np.zeros(2, dtype=np.int64) for case in CASES}
    for stream in range(STREAMS):
        for number, case in enumerate(CASES):
            code = number % 2
            errors = final[stream, number, :, counted, :, :braid.INFO_COLUMNS] != \
                sent[stream][code][:, counted]
            result[case] += (errors.size, int(errors.sum()))
    return result


# =============================================================================
# Study
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="BER of the pair with one line worse")
    parser.add_argument("--points", type=float, nargs="+", default=POINTS,
                        help="Es/N0 of the primary's line in dB")
    parser.add_argument("--trials", type=int, default=TRIALS, help="trials per point")
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--variant", choices=("fixed", "float"), default="fixed")
    options = parser.parse_args()
    begin = time.time()

    print("%s point, %d streams of %d block rows per trial, %d trials per point, the "
          "secondary's line %.1f dB below the primary's" % (
              options.variant, STREAMS, ROWS, options.trials, OFFSET_DB), flush=True)
    balanced = check_share()

    jobs = [(point, options.variant, 7_000_000 + int(round(point * 100)) * 100 + number)
            for point in options.points for number in range(options.trials)]
    totals = {point: {case: np.zeros(2, dtype=np.int64) for case in CASES}
              for point in options.points}
    with Pool(options.workers) as pool:
        for number, result in enumerate(pool.imap(trial, jobs)):
            point = jobs[number][0]
            for case in CASES:
                totals[point][case] += result[case]
            if (number + 1) % options.trials == 0:
                print("%.2f dB done after %.0f s" % (point, time.time() - begin), flush=True)

    def ber(count):
        return "%.2e" % (count[1] / count[0]) if count[1] else "< %.1e" % (1 / count[0])

    print("")
    print("Post-FEC BER of the information bits, by decoder input")
    print("%-9s %-9s %-12s %-12s %-12s %-12s %-12s" % (
        "P Es/N0", "S Es/N0", "pair", "pair P code", "pair S code", "P alone", "S alone"))
    for point in options.points:
        rows = totals[point]
        both = rows["pair_p"] + rows["pair_s"]
        print("%-9.2f %-9.2f %-12s %-12s %-12s %-12s %-12s" % (
            point, point - OFFSET_DB, ber(both), ber(rows["pair_p"]), ber(rows["pair_s"]),
            ber(rows["alone_p"]), ber(rows["alone_s"])))
    bits = sum(int(totals[p]["pair_p"][0]) for p in options.points)
    print("")
    print("%d information bits per decoder input over all points" % bits)
    print("component share check: %s" % ("PASS" if balanced else "FAIL"))
    print("run time %.0f s" % (time.time() - begin))
    return 0 if balanced else 1


if __name__ == "__main__":
    sys.exit(main())
