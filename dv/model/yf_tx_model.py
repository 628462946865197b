#!/usr/bin/env python3
# =============================================================================
# yf_tx_model.py : line beats of the model for a host beat file
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from yf_model import tx  # noqa: E402
from yf_model.hexio import bits_from_hex, hex_from_bits  # noqa: E402


def read_beats(path):
    """One host beat per line as hex, or the `segment cycle data` records of the testbench."""
    words = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                words.append(fields[-1])
    return bits_from_hex(words, tx.BEAT_W) if words else np.zeros((0, tx.BEAT_W), np.uint8)


def main():
    parser = argparse.ArgumentParser(description="Write the model's line beats for host beats.")
    parser.add_argument("--beats-in", required=True, help="host beats from the start, one a line")
    parser.add_argument("--line-out", required=True, help="line beats as `data pilot` hex, one a line")
    parser.add_argument("--beats", type=int, help="line beats to write (default whole frames of the input)")
    parser.add_argument("--leading-zeros", type=int, default=0, help="zero host beats before the input")
    args = parser.parse_args()

    host = read_beats(args.beats_in)
    host = np.concatenate([np.zeros((args.leading_zeros, tx.BEAT_W), np.uint8), host])
    beats = args.beats or -(-len(host) // tx.FRAME_HOST_BEATS) * tx.FRAME_BEATS
    line = tx.model_line(host, beats)
    pilot = np.tile(tx.PILOT_MASK_BITS, (len(line), 1))
    with open(args.line_out, "w") as handle:
        for data, mask in zip(hex_from_bits(line), hex_from_bits(pilot)):
            handle.write("%s %s\n" % (data, mask))
    return 0


if __name__ == "__main__":
    sys.exit(main())
