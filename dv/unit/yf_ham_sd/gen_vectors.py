#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : Hamming(128,119) Chase decoder vectors
# =============================================================================
"""Write the vector files that tb_yf_ham_sd reads.

Each line of ham_sd.hex holds, from the most significant end, a flag byte
(bit 0 fail, 7:1 vector class), the expected codeword and the 128 LLRs, LLR
b in bits 5b to 5b+4. latency.txt holds the latency of the design
description.
"""

import argparse
import os
import pathlib
import re
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from yf_dec import channel  # noqa: E402
from yf_model import stc, stc_dec  # noqa: E402

HAM_N = stc_dec.HAM_N
LLR_W = 5
LLR_STEP = 0.5
LITERAL_CHECKS = 600
LATENCY_RULE = r"The latency is (\d+) enabled\s+cycles \(``LATENCY`` in ``yf_ham_sd``\)"
CLASSES = ("clean", "awgn", "random", "zero", "zero_some", "ties", "ties_boundary",
           "equal", "minus16", "minus16_word", "no_candidate")


# =============================================================================
# Stimulus
# =============================================================================
def codewords(rng, count):
    return stc.encode_inner(rng.integers(0, 2, (count, stc_dec.HAM_K), dtype=np.uint8))


def signed(bits, magnitude):
    return np.where(bits == 1, -magnitude, magnitude).astype(np.int64)


def awgn(rng, count, esn0_db):
    """Even bits on the sign, odd bits on the amplitude of one dimension."""
    words = codewords(rng, count)
    received = channel.transmit(words[:, 0::2], words[:, 1::2], esn0_db, rng)
    sign, amplitude = channel.llr(received, esn0_db)
    llr = np.empty(words.shape)
    llr[:, 0::2] = sign
    llr[:, 1::2] = amplitude
    return channel.quantise(llr, LLR_STEP).astype(np.int64)


def ties_boundary(rng, count):
    """Equal reliabilities around the fourth and fifth least reliable."""
    result = []
    for _ in range(count):
        bits = codewords(rng, 1)[0]
        magnitude = rng.integers(6, 16, HAM_N)
        low = rng.integers(0, 5)
        below = rng.integers(0, 5)
        equal = rng.integers(2, 6)
        places = rng.permutation(HAM_N)
        magnitude[places[:below]] = rng.integers(0, max(low, 1), below) if low else 0
        magnitude[places[below:below + equal]] = low
        flips = rng.random(HAM_N) < 0.04
        result.append(signed(bits ^ flips, magnitude))
    return np.array(result)


def cases(rng, scale):
    listed = []

    def add(llr, label):
        for row in np.atleast_2d(llr):
            listed.append((np.asarray(row, dtype=np.int64), CLASSES.index(label)))

    add(signed(codewords(rng, 16), 15), "clean")
    for esn0_db in (6.0, 8.0, 10.0, 11.0, 12.0, 14.0):
        add(awgn(rng, 150 * scale, esn0_db), "awgn")
    add(rng.integers(-16, 16, (300 * scale, HAM_N)), "random")

    # zero LLRs
    add(np.zeros((2, HAM_N), dtype=np.int64), "zero")
    for fraction in (0.05, 0.3, 0.9):
        llr = awgn(rng, 40 * scale, 10.0)
        llr[rng.random(llr.shape) < fraction] = 0
        add(llr, "zero_some")

    # ties
    for levels in ((1, 2), (0, 1), (3, 3), (0, 15)):
        bits = codewords(rng, 40 * scale) ^ (rng.random((40 * scale, HAM_N)) < 0.03)
        add(signed(bits, rng.choice(levels, bits.shape)), "ties")
    add(ties_boundary(rng, 200 * scale), "ties_boundary")
    for magnitude in (0, 1, 7, 15):
        add(signed(rng.integers(0, 2, (20 * scale, HAM_N)), magnitude), "equal")

    # -16 read as -15
    llr = awgn(rng, 60 * scale, 11.0)
    llr[(llr < 0) & (rng.random(llr.shape) < 0.5)] = -16
    llr[rng.random(llr.shape) < 0.02] = -16
    add(llr, "minus16")
    add(np.full((2, HAM_N), -16), "minus16_word")
    word = np.full(HAM_N, -16)
    word[rng.choice(HAM_N, 4, replace=False)] = -15
    add(word, "minus16_word")

    # words that no pattern decodes
    found = []
    while len(found) < 60 * scale:
        llr = rng.integers(-16, 16, (2000, HAM_N))
        _, fail, _ = stc_dec.chase(llr)
        found += list(llr[fail])
    add(np.array(found[:60 * scale]), "no_candidate")
    return listed


# =============================================================================
# Rules, word by word
# =============================================================================
def literal_chase(llr):
    """The decoding rules, written out for one word."""
    llr = [max(int(value), -15) for value in llr]
    hard = [1 if value < 0 else 0 for value in llr]
    reliability = [abs(value) for value in llr]
    weak = sorted(range(HAM_N), key=lambda b: (reliability[b], b))[:4]
    best = None
    for p in range(16):
        candidate = list(hard)
        for i in range(4):
            if p >> i & 1:
                candidate[weak[i]] ^= 1
        syndrome = 0
        for b in range(HAM_N):
            if candidate[b]:
                syndrome ^= int(stc_dec.HAM_COLUMNS[b])
        if syndrome != 0:
            columns = [j for j in range(HAM_N) if stc_dec.HAM_COLUMNS[j] == syndrome]
            if not columns:
                continue
            candidate[columns[0]] ^= 1
        metric = sum(reliability[b] for b in range(HAM_N) if candidate[b] != hard[b])
        if best is None or metric < best[0]:
            best = (metric, candidate)
    if best is None:
        return np.array(hard, dtype=np.uint8), True
    return np.array(best[1], dtype=np.uint8), False


# =============================================================================
# Files
# =============================================================================
def to_int(bits):
    return int("".join(str(int(b)) for b in bits[::-1]), 2)


def llr_int(llr):
    value = 0
    for b, item in enumerate(llr):
        value |= (int(item) & ((1 << LLR_W) - 1)) << (LLR_W * b)
    return value


def latency_of(document):
    match = re.search(LATENCY_RULE, document.read_text())
    if not match:
        sys.exit(f"no yf_ham_sd latency in {document.name}")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser(description="Hamming(128,119) Chase decoder vectors")
    parser.add_argument("--out", type=pathlib.Path, required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=int, default=1, help="multiplies the random counts")
    parser.add_argument("--doc", type=pathlib.Path,
                        default=pathlib.Path(os.environ.get("YF_ROOT", ".")) / "doc" / "staircase_decoder.rst")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    listed = cases(rng, args.scale)
    llr = np.array([item[0] for item in listed])
    labels = np.array([item[1] for item in listed])
    if llr.min() < -16 or llr.max() > 15:
        sys.exit("LLR outside the five-bit range")

    word, fail, _ = stc_dec.chase(llr)
    if (stc_dec.ham_syndrome(word[~fail]) != 0).any():
        sys.exit("model decides a word that is not a codeword")

    # the model against the rules written out, on a sample of every class
    sample = []
    for label in np.unique(labels):
        members = np.flatnonzero(labels == label)
        sample += list(rng.permutation(members)[:LITERAL_CHECKS // len(CLASSES)])
    for i in sample:
        literal_word, literal_fail = literal_chase(llr[i])
        if literal_fail != fail[i] or (literal_word != word[i]).any():
            sys.exit(f"model differs from the written-out rules on vector {i} ({CLASSES[labels[i]]})")

    digits = (8 + HAM_N + LLR_W * HAM_N) // 4
    lines = []
    for i in range(len(listed)):
        flags = (int(labels[i]) << 1) | int(fail[i])
        value = (flags << (HAM_N + LLR_W * HAM_N)) | (to_int(word[i]) << (LLR_W * HAM_N)) | llr_int(llr[i])
        lines.append(f"{value:0{digits}x}")
    (args.out / "ham_sd.hex").write_text("\n".join(lines) + "\n")
    (args.out / "ham_sd.count").write_text(f"{len(lines)}\n")
    (args.out / "latency.txt").write_text(f"{latency_of(args.doc)}\n")

    histogram = np.bincount(labels, minlength=len(CLASSES))
    print(f"ham_sd: {len(lines)} vectors, {int(fail.sum())} expected fails, "
          f"{len(sample)} checked against the written-out rules, by class "
          + ", ".join(f"{name} {count}" for name, count in zip(CLASSES, histogram)))


if __name__ == "__main__":
    main()
