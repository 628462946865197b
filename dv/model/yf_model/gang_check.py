#!/usr/bin/env python3
# =============================================================================
# gang_check.py : pair test stimulus and pair scoreboard
# =============================================================================
"""Stimulus and scoreboard of the pair tests of tb_gang (yf_gang_pair).

tb_gang reads and writes the files of the corresponding test of tb_top once
per instance, with the suffix _p (primary) or _s (secondary) ahead of the
extension, each in the format of tb_top:

=====================================  ==========================================
File                                   Content
=====================================  ==========================================
``line_llr_p.hex``, ``line_llr_s.hex``  LLR beats of each line, written by gen
``line_rx_p.log``, ``line_rx_s.log``    ``cycle llr`` of every line beat taken
``host_rx_p.hex``, ``host_rx_s.hex``    ``segment cycle tuser data`` of host RX
``host_p.hex``, ``host_s.hex``          ``segment cycle data`` of host TX
``line_p.hex``, ``line_s.hex``          ``segment cycle data pilot`` of line TX
``line_bursts_p.txt``, ``_s.txt``       bursts planted by gen on each line
``rx_runs.txt``                         starts, stops and resets of the pair
                                        receive direction, once for the pair
``tb_results.txt``                      the records of tb_top with ``_p`` or
                                        ``_s`` after the key
=====================================  ==========================================

gen writes both LLR files from the same start without skew. The testbench
delays each line by +LINE_SKEW_P and +LINE_SKEW_S beats and adds gaps with
+LINE_GAP_PCT_P and +LINE_GAP_PCT_S, and the check takes the skew of each
line from the cycles of its log.

The records of tb_results.txt that the check reads are given below. Values
are decimal unless they start with 0x.

=========================================  ====================================
Record                                     Meaning
=========================================  ====================================
``counters_p LABEL CYCLE CLEAR V0 .. V7``  counter snapshot, as ``counters``
``inject_p SEGMENT CYCLE ENABLE RATE SEED``  injector write, as ``inject``
``alarm_setup_p``, ``alarm_poll_p``        alarm records, as in tb_top
``gang_status_p CYCLE VALUE``              read of GANG_STATUS
``gang_int_status_p CYCLE VALUE``          read of GANG_INT_STATUS
``gang_lead_p CYCLE VALUE``                read of GANG_LEAD
=========================================  ====================================
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from yf_model import gang, rx, rx_check, rx_counters, tx  # noqa: E402

ROLES = gang.ROLES
NAMES = {"p": "primary", "s": "secondary"}


def suffixed(path, role):
    stem, extension = os.path.splitext(path)
    return "%s_%s%s" % (stem, role, extension)


# =============================================================================
# Stimulus
# =============================================================================
def line_option(text):
    role, _, rest = text.partition(":")
    if role not in ROLES:
        raise argparse.ArgumentTypeError("%s does not start with p: or s:" % text)
    return role, tuple(float(word) if "." in word else int(word) for word in rest.split(":"))


def generate(options):
    rng = np.random.default_rng(options.seed)
    host = {role: rng.integers(0, 2, size=(options.frames * tx.FRAME_HOST_BEATS, tx.BEAT_W),
                               dtype=np.uint8) for role in ROLES}
    bits = dict(zip(ROLES, gang.pair_lines(host["p"], host["s"])))
    start = int(rng.integers(0, rx.FRAME_BEATS - 100)) * rx.BEAT_W + int(rng.integers(0, rx.BEAT_W))
    noise = {"p": options.esn0_p, "s": options.esn0_s}

    for role in ROLES:
        flat = bits[role].reshape(-1)
        llr = rx.clean_llrs(flat)
        if noise[role] is not None:
            noisy = rx.awgn_llrs(flat, noise[role], rng, metric=options.metric)
            first = options.noisy_from * rx.FRAME_POSITIONS
            llr[first:] = noisy[first:]
        for line, (frame,) in options.faw_miss:
            if line == role:
                llr[frame * rx.FRAME_POSITIONS + tx.DATA_POSITIONS[:tx.FAW_W]] = 0
        spans = [rx_check.add_burst(llr, flat, frame, row, length, rng)
                 for line, (frame, row, length) in options.burst if line == role]
        if spans:
            with open(suffixed("line_bursts.txt", role), "w") as handle:
                for span in spans:
                    handle.write("braided_block_row %d %d\n" % (
                        (span.min() - start) // rx.BEAT_W, (span.max() - start) // rx.BEAT_W))

        llr = llr[start:]
        count = len(llr) // rx.BEAT_W
        if options.beats:
            count = min(count, options.beats)
        words = rx.llr_words(llr[:count * rx.BEAT_W].reshape(count, rx.BEAT_W))
        with open(suffixed("line_llr.hex", role), "w") as handle:
            handle.write("\n".join(words) + "\n")
        print("%s line: %d frames, %d line beats from line bit %d, Es/N0 %s" % (
            NAMES[role], options.frames, count, start, noise[role]))
    np.savez_compressed("gang_source.npz", host_p=host["p"], host_s=host["s"], bits_p=bits["p"],
                        bits_s=bits["s"], start=start)
    return 0


def build_parser():
    parser = argparse.ArgumentParser(description="Pair stimulus and host RX scoreboard.")
    sub = parser.add_subparsers(dest="command", required=True)

    gen = sub.add_parser("gen")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--frames", type=int, default=5)
    gen.add_argument("--beats", type=int, default=0)
    gen.add_argument("--esn0-p", type=float, help="Es/N0 of the primary's line, clean without")
    gen.add_argument("--esn0-s", type=float, help="Es/N0 of the secondary's line, clean without")
    gen.add_argument("--noisy-from", type=int, default=0, help="first TX frame with noise")
    gen.add_argument("--metric", default="exact", choices=["exact", "maxlog"])
    gen.add_argument("--faw-miss", type=line_option, nargs="*", default=[], metavar="LINE:FRAME",
                     help="TX frames of a line (p or s) whose FAW LLRs are zero")
    gen.add_argument("--burst", type=line_option, nargs="*", default=[],
                     metavar="LINE:FRAME:ROW:LENGTH",
                     help="wrong LLRs across the start of a frame row of one line")
    return parser


def main():
    options = build_parser().parse_args()
    if options.command == "gen":
        return generate(options)
    return check(options)


if __name__ == "__main__":
    sys.exit(main())
