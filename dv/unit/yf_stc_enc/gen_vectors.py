#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : staircase encoder stimulus and expected words
# =============================================================================
"""Write the files that tb_yf_stc_enc reads.

stc_enc_stimulus.txt holds the runs of the encoder in order. A run is the
line `run PAIRS END CUT`, followed by PAIRS lines of one information row pair
each (956 bits in hex, most significant digit first). END is `drain` when the
testbench waits for every word of the run before it stops the encoder, and
`cut` or `reset` when it stops the encoder after CUT row pairs without
waiting, by i_run or by i_rst_n.

stc_enc_expected.txt holds, for every run, the line `run WORDS` followed by
WORDS lines `FIRST CODED`, the complete coded words of the row pairs of the
run from the model (yf_model.stc), with o_coded_first and o_coded in hex. A
cut run may end with any prefix of its words.
"""

import argparse
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(os.environ.get("YF_ROOT", pathlib.Path(__file__).resolve().parents[3]))
                       / "dv" / "model"))

from yf_model import stc  # noqa: E402
from yf_model.hexio import hex_from_bits  # noqa: E402

PAIR_W = 2 * stc.INFO_COLUMNS
PAIRS_PER_FRAME = stc.FRAME_INFO_BITS // PAIR_W
PAIRS_PER_BLOCK = stc.ROWS // 2
WORD_W = 1024
WORDS_PER_FRAME = stc.INNER_WORDS * stc.HAM_N // WORD_W
UNITS_PER_PAIR = 15
UNITS_PER_WORD = 14


# =============================================================================
# Model
# =============================================================================
def coded_words(pairs):
    """Complete coded words of a run of row pairs from block 0."""
    encoder = stc.StaircaseEncoder()
    words = []
    for first in range(0, len(pairs), PAIRS_PER_FRAME):
        frame = np.zeros((PAIRS_PER_FRAME, PAIR_W), dtype=np.uint8)
        given = pairs[first:first + PAIRS_PER_FRAME]
        frame[:len(given)] = given
        info = frame.reshape(stc.BLOCKS_PER_FRAME, stc.ROWS, stc.INFO_COLUMNS)

        staircase = np.zeros(stc.STAIRCASE_BITS + stc.PAD_BITS, dtype=np.uint8)
        for block in range(stc.BLOCKS_PER_FRAME):
            staircase[block * stc.BLOCK_BITS:(block + 1) * stc.BLOCK_BITS] = encoder.encode_block(info[block]).reshape(-1)
        fec = stc.encode_inner(staircase.reshape(stc.INNER_WORDS, stc.HAM_K)).reshape(WORDS_PER_FRAME, WORD_W)

        count = WORDS_PER_FRAME if len(given) == PAIRS_PER_FRAME else len(given) * UNITS_PER_PAIR // UNITS_PER_WORD
        words.append(fec[:count])
    return np.concatenate(words) if words else np.zeros((0, WORD_W), dtype=np.uint8)


# =============================================================================
# Runs
# =============================================================================
def plan(rng):
    """(pairs, end, cut) of each run.

    The first run crosses a frame boundary. Every run starts from block 0, so
    the later ones also check that a stop or a reset clears the code.
    """
    return [
        (PAIRS_PER_FRAME + 3 * PAIRS_PER_BLOCK + int(rng.integers(0, PAIRS_PER_BLOCK)), "drain", 0),
        (2 * PAIRS_PER_BLOCK, "cut", int(rng.integers(PAIRS_PER_BLOCK - 20, PAIRS_PER_BLOCK + 20))),
        (2 * PAIRS_PER_BLOCK + int(rng.integers(1, 40)), "drain", 0),
        (2 * PAIRS_PER_BLOCK, "reset", int(rng.integers(PAIRS_PER_BLOCK + 1, 2 * PAIRS_PER_BLOCK))),
        (PAIRS_PER_BLOCK + int(rng.integers(1, 40)), "drain", 0),
    ]


def main():
    parser = argparse.ArgumentParser(description="Write the staircase encoder test vectors.")
    parser.add_argument("--out", default=".", help="folder for the two files")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    out = pathlib.Path(args.out)
    with open(out / "stc_enc_stimulus.txt", "w") as stimulus, open(out / "stc_enc_expected.txt", "w") as expected:
        for count, end, cut in plan(rng):
            pairs = rng.integers(0, 2, size=(count, PAIR_W), dtype=np.uint8)
            stimulus.write("run %d %s %d\n" % (count, end, cut))
            stimulus.writelines("%s\n" % word for word in hex_from_bits(pairs))

            given = pairs if end == "drain" else pairs[:cut]
            words = coded_words(given)
            expected.write("run %d\n" % len(words))
            for index, word in enumerate(hex_from_bits(words) if len(words) else []):
                expected.write("%d %s\n" % (int(index % WORDS_PER_FRAME == 0), word))
            print("run of %d row pairs (%s %d): %d words" % (count, end, cut, len(words)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
