#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : staircase t=3 decoder vectors
# =============================================================================
"""Write the vector files that tb_yf_bch_hd_stc reads.

Each line of bch_hd_stc.hex holds, from the most significant end, a flag
byte, the expected word and the received word (bit k is v[k]). Flag bits
are 0 fail, 2:1 count and 7:3 the number of injected errors (31 for a word
that is not a codeword plus a pattern). bch_hd_stc_check.hex holds the 32
check rows and latency.txt the latency of the design description.
"""

import argparse
import os
import pathlib
import re
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from yf_model import stc, stc_dec, stc_dec_galois  # noqa: E402

N = stc_dec.N
PARITY_START = stc_dec.K
NOT_A_PATTERN = 31
GALOIS_PER_CLASS = 12
LATENCY_RULE = r"The latency is (\d+) enabled\s+cycles \(``LATENCY`` in ``yf_bch_hd_stc``\)"


# =============================================================================
# Error patterns
# =============================================================================
def pattern(positions):
    error = np.zeros(N, dtype=np.uint8)
    error[list(positions)] = 1
    return error


def random_patterns(rng, weight, count, low=0, high=N):
    return [pattern(rng.choice(np.arange(low, high), weight, replace=False)) for _ in range(count)]


def bch_only_words():
    """Shifts of m1 m3 m5 that break a parity: zero BCH syndromes, odd weight."""
    bch_generator = stc_dec.GENERATOR
    # divide out (x^2 + 1) to get m1 m3 m5
    quotient = 0
    remainder = bch_generator
    for degree in range(32, 1, -1):
        if remainder >> degree & 1:
            quotient |= 1 << (degree - 2)
            remainder ^= 0b101 << (degree - 2)
    words = []
    for shift in (0, 1, 7, 400, 991):
        poly = quotient << shift
        words.append(np.array([(poly >> (N - 1 - k)) & 1 for k in range(N)], dtype=np.uint8))
    return words


def outside_root_word():
    """A word whose BCH syndromes are those of one error at alpha^1022."""
    remainder = 1 << stc_dec.ORDER - 1
    generator = stc_dec.MINIMAL_POLYS
    bch = 1
    for poly in generator:
        product = 0
        for degree in range(11):
            if poly >> degree & 1:
                product ^= bch << degree
        bch = product
    for degree in range(stc_dec.ORDER - 1, 29, -1):
        if remainder >> degree & 1:
            remainder ^= bch << (degree - 30)
    return np.array([(remainder >> (N - 1 - k)) & 1 for k in range(N)], dtype=np.uint8)


def positions_of(locators):
    """Bit positions of locators alpha^e, or None when one is no locator of the word."""
    exponents = [int(stc_dec.LOG[x]) for x in locators]
    if any(x == 0 for x in locators) or any(e > N - 1 for e in exponents) or len(set(exponents)) < len(exponents):
        return None
    return [N - 1 - e for e in exponents]


def syndrome_inverse():
    """GF(2) inverse of the check rows restricted to the 32 parity bits."""
    matrix = stc_dec.SYNDROME_MATRIX[PARITY_START:].T.astype(np.uint8)
    size = len(matrix)
    work = np.concatenate([matrix, np.eye(size, dtype=np.uint8)], axis=1)
    for column in range(size):
        pivot = column + int(np.flatnonzero(work[column:, column])[0])
        work[[column, pivot]] = work[[pivot, column]]
        for row in np.flatnonzero(work[:, column]):
            if row != column:
                work[row] ^= work[column]
    return work[:, size:]


SYNDROME_INVERSE = syndrome_inverse()


def word_with_syndrome(s1, s3, s5, even, odd):
    """A word, nonzero in the parity bits only, with the given syndromes."""
    target = np.concatenate([(np.array([s1, s3, s5])[:, None] >> np.arange(stc_dec.M)).reshape(-1) & 1,
                             [even, odd]]).astype(np.int64)
    word = np.zeros(N, dtype=np.uint8)
    word[PARITY_START:] = (SYNDROME_INVERSE.astype(np.int64) @ target) & 1
    return word


def cases(rng, scale):
    messages = rng.integers(0, 2, (48, stc_dec.K), dtype=np.uint8)
    codewords = np.concatenate([np.zeros((1, N), dtype=np.uint8), stc.encode_components(messages)])
    if not stc_dec.is_codeword(codewords).all():
        sys.exit("encoded word is not a codeword")

    def pick():
        return codewords[rng.integers(len(codewords))]

    listed = []

    def add(word, error, injected, label):
        listed.append((word, error, injected, label))

    # no errors
    for word in codewords:
        add(word, pattern([]), 0, "clean")

    # one error at every bit
    for k in range(N):
        add(pick(), pattern([k]), 1, "single")

    # two errors: neighbours, ends, parity part, random
    for k in range(N - 1):
        add(pick(), pattern([k, k + 1]), 2, "double_adjacent")
    for pair in ((0, 1021), (0, 1020), (1, 1021), (0, 2), (1019, 1021), (989, 990)):
        add(pick(), pattern(pair), 2, "double_ends")
    for i in range(PARITY_START, N):
        for k in range(i + 1, N):
            add(pick(), pattern([i, k]), 2, "double_parity")
    for e in random_patterns(rng, 2, 200 * scale):
        add(pick(), e, 2, "double_random")

    # three errors: neighbours, ends, parity part, even and odd only, random
    for k in range(N - 2):
        add(pick(), pattern([k, k + 1, k + 2]), 3, "triple_adjacent")
    for k in range(2, N - 2):
        if k % 37 == 0:
            add(pick(), pattern([0, k, 1021]), 3, "triple_ends")
            add(pick(), pattern([1, k, 1020]), 3, "triple_ends")
    for triple in ((0, 1, 1021), (0, 1020, 1021), (0, 1, 2), (1019, 1020, 1021), (0, 511, 1021)):
        add(pick(), pattern(triple), 3, "triple_ends")
    for e in random_patterns(rng, 3, 100 * scale, low=PARITY_START):
        add(pick(), e, 3, "triple_parity")
    for parity in (0, 1):
        for _ in range(50 * scale):
            add(pick(), pattern(rng.choice(np.arange(parity, N, 2), 3, replace=False)), 3, "triple_same_parity")
    for e in random_patterns(rng, 3, 600 * scale):
        add(pick(), e, 3, "triple_random")

    # four errors must all be refused
    for k in range(0, N - 3, 3):
        add(pick(), pattern([k, k + 1, k + 2, k + 3]), 4, "quad_adjacent")
    for quad in ((0, 1, 1020, 1021), (0, 2, 4, 6), (1, 3, 5, 7), (1014, 1016, 1018, 1020)):
        add(pick(), pattern(quad), 4, "quad_ends")
    for e in random_patterns(rng, 4, 400 * scale):
        add(pick(), e, 4, "quad_random")

    # five to eight errors
    for weight in range(5, 9):
        for e in random_patterns(rng, weight, 150 * scale):
            add(pick(), e, weight, f"many_{weight}")

    # words with zero BCH syndromes and a broken parity
    for word in bch_only_words():
        add(pick() ^ word, pattern([]), NOT_A_PATTERN, "bch_only")
        add(pick() ^ word, pattern([rng.integers(N)]), NOT_A_PATTERN, "bch_only_plus")

    # a locator root at alpha^1022, alone and with further errors
    outside = outside_root_word()
    add(pick() ^ outside, pattern([]), NOT_A_PATTERN, "outside_root")
    for weight in (1, 2):
        for e in random_patterns(rng, weight, 20):
            add(pick() ^ outside, e, NOT_A_PATTERN, "outside_root_plus")

    # patterns that reach the special branches of the locator solution, with
    # D = S1^3 + S3 and A = S1^5 + S5
    omega = int(stc_dec.EXP[341])
    for e in range(341):
        group = positions_of([int(stc_dec.EXP[e]), int(stc_dec.EXP[e + 341]), int(stc_dec.EXP[e + 682])])
        add(pick(), pattern(group) if group else pattern([N - 1 - e, N - 1 - e - 341]),
            3 if group else 2, "omega_triple" if group else "omega_pair")
    for _ in range(100 * scale):
        e = int(rng.integers(stc_dec.ORDER))
        pair = positions_of([int(stc_dec.EXP[e]), int(stc_dec.EXP[(e + 341) % stc_dec.ORDER])])
        if pair:
            add(pick(), pattern(pair), 2, "omega_pair")
    made = 0
    while made < 150 * scale:
        s1 = int(rng.integers(1, 1 << stc_dec.M))
        beta = int(rng.integers(1, 1 << stc_dec.M))
        roots = [s1 ^ int(stc_dec.gf_mul(beta, stc_dec.gf_pow(omega, i))) for i in range(3)]
        triple = positions_of(roots)
        if triple:
            add(pick(), pattern(triple), 3, "cube_triple")
            made += 1

    # words of chosen syndromes
    field = 1 << stc_dec.M
    for _ in range(600 * scale):
        values = rng.integers(0, field, 3)
        add(pick() ^ word_with_syndrome(*values, *rng.integers(0, 2, 2)), pattern([]),
            NOT_A_PATTERN, "syndrome_random")
    for _ in range(60 * scale):
        s1 = int(rng.integers(0, field))
        s5 = int(rng.integers(1, field)) ^ int(stc_dec.gf_pow(s1, 5))
        add(pick() ^ word_with_syndrome(s1, int(stc_dec.gf_pow(s1, 3)), s5, *rng.integers(0, 2, 2)),
            pattern([]), NOT_A_PATTERN, "syndrome_d_zero")
    for _ in range(200 * scale):
        s1 = int(rng.integers(0, field))
        s3 = int(rng.integers(0, field))
        add(pick() ^ word_with_syndrome(s1, s3, int(stc_dec.gf_pow(s1, 5)), *rng.integers(0, 2, 2)),
            pattern([]), NOT_A_PATTERN, "syndrome_a_zero")

    # random words
    for _ in range(50 * scale):
        add(rng.integers(0, 2, N, dtype=np.uint8), pattern([]), NOT_A_PATTERN, "random_word")
    return listed


# =============================================================================
# Expected values and files
# =============================================================================
def to_int(bits):
    return int("".join(str(int(b)) for b in bits[::-1]), 2)


def latency_of(document):
    match = re.search(LATENCY_RULE, document.read_text())
    if not match:
        sys.exit(f"no yf_bch_hd_stc latency in {document.name}")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser(description="Staircase t=3 decoder vectors")
    parser.add_argument("--out", type=pathlib.Path, required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=int, default=1, help="multiplies the random counts")
    parser.add_argument("--doc", type=pathlib.Path,
                        default=pathlib.Path(os.environ.get("YF_ROOT", ".")) / "doc" / "staircase_decoder.rst")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    listed = cases(rng, args.scale)
    sent = np.array([c[0] for c in listed], dtype=np.uint8)
    errors = np.array([c[1] for c in listed], dtype=np.uint8)
    injected = np.array([c[2] for c in listed], dtype=np.int64)
    labels = np.array([c[3] for c in listed])
    received = sent ^ errors

    word, mask, fail, count = stc_dec.decode(received)

    # known answers up to four errors
    low = injected <= 3
    wrong = fail[low] | (count[low] != injected[low]) | (word[low] != sent[low]).any(axis=1)
    if wrong.any():
        sys.exit(f"model misses {int(wrong.sum())} patterns of up to three errors")
    if not fail[injected == 4].all():
        sys.exit("model decodes a pattern of four errors")
    if not fail[np.isin(labels, ["bch_only", "outside_root"])].all():
        sys.exit("model decodes a word with a broken parity or an outside root")
    d_zero = labels == "syndrome_d_zero"
    if not fail[d_zero].all():
        sys.exit("model decodes a word with S3 = S1^3 and S5 != S1^5")
    if not stc_dec.is_codeword(word[~fail]).all():
        sys.exit("model returns a word that is not a codeword")

    # galois decodes a sample of every class
    sample = []
    for label in np.unique(labels):
        members = np.flatnonzero(labels == label)
        sample += list(rng.permutation(members)[:GALOIS_PER_CLASS])
    sample = np.sort(np.array(sample))
    mismatches = stc_dec_galois.compare(received[sample], "galois")
    if mismatches:
        sys.exit("\n".join(mismatches[:10]))

    digits = (8 + 2 * N) // 4
    lines = []
    for i in range(len(listed)):
        flags = (int(injected[i]) << 3) | (int(count[i]) << 1) | int(fail[i])
        value = (flags << (2 * N)) | (to_int(word[i]) << N) | to_int(received[i])
        lines.append(f"{value:0{digits}x}")
    (args.out / "bch_hd_stc.hex").write_text("\n".join(lines) + "\n")
    (args.out / "bch_hd_stc.count").write_text(f"{len(lines)}\n")
    rows = [f"{to_int(row):0{(N + 3) // 4}x}" for row in stc_dec.SYNDROME_MATRIX.T.astype(np.uint8)]
    (args.out / "bch_hd_stc_check.hex").write_text("\n".join(rows) + "\n")
    (args.out / "latency.txt").write_text(f"{latency_of(args.doc)}\n")

    histogram = np.bincount(np.minimum(injected, 9), minlength=10)
    print(f"bch_hd_stc: {len(lines)} vectors, by injected errors {histogram[:9].tolist()}, "
          f"{len(lines) - histogram[:9].sum()} other words, {int(fail.sum())} expected fails, "
          f"{len(sample)} also decoded by galois")


if __name__ == "__main__":
    main()
