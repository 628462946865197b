#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : eBCH t=2 decoder vectors from galois
# =============================================================================
"""Write the vector files that tb_yf_bch_hd reads.

Each vector line holds, from the most significant end, an 8-bit flag byte,
the expected word and the received word (bit k is v[k]). Flag bits are
0 fail, 2:1 count, 3 free (four or more errors, only a successful decode
is checked for being a codeword) and 7:4 the number of injected errors.
The check file holds the 2m+1 parity-check rows used for that test.
"""

import argparse
import pathlib
import sys

import galois
import numpy as np

# code parameters per field size
CODES = {
    8: {"poly": "x^8 + x^4 + x^3 + x^2 + 1", "generator": 0x16F63},
    4: {"poly": "x^4 + x + 1", "generator": 0x1D1},
}

FLAG_FREE = 0x08

# vectors of up to three errors that galois also decodes
CROSS_CHECKS = 4096


# =============================================================================
# Code model
# =============================================================================
class ExtendedBch:
    def __init__(self, m):
        self.m = m
        self.n = 2**m
        field = galois.GF(2**m, irreducible_poly=CODES[m]["poly"])
        self.code = galois.BCH(self.n - 1, self.n - 1 - 2 * m, extension_field=field, alpha=field(2))
        if int(self.code.generator_poly) != CODES[m]["generator"]:
            sys.exit(f"galois generator {self.code.generator_poly} is not the specified g(x)")
        self.k = self.code.k
        self.check_rows = self._check_rows(field)

    # rows for S1 and S3 bits, then overall parity
    def _check_rows(self, field):
        alpha = field(2)
        rows = np.zeros((2 * self.m + 1, self.n), dtype=np.uint8)
        for position in range(self.n - 1):
            exponent = self.n - 2 - position
            for row, power in ((0, 1), (self.m, 3)):
                value = int(alpha ** (power * exponent))
                for bit in range(self.m):
                    rows[row + bit, position] = (value >> bit) & 1
        rows[2 * self.m, :] = 1
        return rows

    def syndrome_bits(self, words):
        return (words.astype(np.int64) @ self.check_rows.T.astype(np.int64)) % 2

    def encode(self, messages):
        body = np.asarray(self.code.encode(galois.GF2(messages)), dtype=np.uint8)
        parity = body.sum(axis=1, dtype=np.int64) % 2
        return np.concatenate([body, parity[:, None].astype(np.uint8)], axis=1)

    # galois BCH decode of v[0..n-2], then the extended-bit rule; repeated
    # bodies are decoded once
    def reference(self, received):
        bodies, inverse = np.unique(received[:, : self.n - 1], axis=0, return_inverse=True)
        decoded, errors = self.code.decode(galois.GF2(bodies), output="codeword", errors=True)
        decoded = np.asarray(decoded, dtype=np.uint8)[inverse.ravel()]
        errors = np.atleast_1d(errors)[inverse.ravel()]
        parity = received.sum(axis=1, dtype=np.int64) % 2
        words = received.copy()
        fail = np.zeros(len(received), dtype=bool)
        count = np.zeros(len(received), dtype=np.int64)
        for i, bch_errors in enumerate(errors):
            if bch_errors < 0:
                fail[i] = True
                continue
            flip = parity[i] ^ (bch_errors % 2)
            if bch_errors + flip > 2:
                fail[i] = True
                continue
            words[i, : self.n - 1] = decoded[i]
            words[i, self.n - 1] ^= flip
            count[i] = bch_errors + flip
        return words, fail, count, errors


# =============================================================================
# Error patterns
# =============================================================================
def pattern(n, positions):
    error = np.zeros(n, dtype=np.uint8)
    error[list(positions)] = 1
    return error


def random_patterns(rng, n, weight, count, low=0, high=None):
    high = n if high is None else high
    return [pattern(n, rng.choice(np.arange(low, high), weight, replace=False)) for _ in range(count)]


def m8_cases(code, rng, scale):
    n = code.n
    ext = n - 1
    messages = rng.integers(0, 2, (64 * scale, code.k), dtype=np.uint8)
    codewords = np.concatenate([np.zeros((1, n), dtype=np.uint8), code.encode(messages)])

    def pick():
        return codewords[rng.integers(len(codewords))]

    cases = []
    cases += [(codewords[0], pattern(n, []))]
    cases += [(word, pattern(n, [])) for word in codewords[1 : 1 + 16 * scale]]
    cases += [(pick(), pattern(n, [k])) for k in range(n)]
    cases += [(pick(), e) for e in random_patterns(rng, n, 1, 32 * scale)]
    cases += [(pick(), pattern(n, [i, k])) for i in range(n) for k in range(i + 1, n)]
    cases += [(codewords[0], e) for e in random_patterns(rng, n, 2, 8 * scale)]
    cases += [(pick(), e) for e in random_patterns(rng, n, 3, 2048 * scale)]
    cases += [(pick(), pattern(n, list(rng.choice(ext, 2, replace=False)) + [ext])) for _ in range(32 * scale)]
    cases += [(codewords[0], e) for e in random_patterns(rng, n, 3, 8 * scale)]

    # three BCH errors that a decoder without the parity check would take
    # for one or two errors
    misread = []
    while len(misread) < 64 * scale:
        errors = random_patterns(rng, n, 3, 64, high=ext)
        _, bch_errors = code.code.decode(galois.GF2(np.array(errors)[:, :ext]), errors=True)
        misread += [e for e, found in zip(errors, bch_errors) if found in (1, 2)]
    cases += [(pick(), e) for e in misread[: 64 * scale]]

    for weight in range(4, 9):
        cases += [(pick(), e) for e in random_patterns(rng, n, weight, 16 * scale)]
    return cases, len(misread[: 64 * scale])


def m4_cases(code):
    n = code.n
    values = np.arange(2**code.k)
    messages = ((values[:, None] >> np.arange(code.k - 1, -1, -1)) & 1).astype(np.uint8)
    codewords = code.encode(messages)

    patterns = np.arange(2**n)
    bits = ((patterns[:, None] >> np.arange(n)) & 1).astype(np.uint8)
    weights = bits.sum(axis=1)
    low = bits[weights <= 3]
    four = bits[weights == 4]

    # every codeword with up to three errors, two codewords with four
    cases = [(word, e) for word in codewords for e in low]
    cases += [(word, e) for word in codewords[:2] for e in four]
    return cases


# =============================================================================
# Expected results and files
# =============================================================================
def to_int(bits):
    return int("".join(str(int(b)) for b in bits[::-1]), 2)


def write_vectors(code, cases, directory, name, rng):
    codewords = np.array([c for c, _ in cases], dtype=np.uint8)
    errors = np.array([e for _, e in cases], dtype=np.uint8)
    received = codewords ^ errors
    weights = errors.sum(axis=1)

    if code.syndrome_bits(codewords).any():
        sys.exit(f"{name}: an encoded word fails the parity checks")

    # galois decodes every free vector and a sample of the others
    known = np.flatnonzero(weights <= 3)
    sample = np.sort(np.concatenate([np.flatnonzero(weights >= 4), rng.permutation(known)[:CROSS_CHECKS]]))
    ref_words = received.copy()
    ref_fail = np.zeros(len(cases), dtype=bool)
    ref_count = np.zeros(len(cases), dtype=np.int64)
    ref_words[sample], ref_fail[sample], ref_count[sample], _ = code.reference(received[sample])
    good = ~ref_fail[sample]
    if code.syndrome_bits(ref_words[sample][good]).any():
        sys.exit(f"{name}: galois returned a word that is not a codeword")

    # up to three errors the answer is known, and galois must agree
    bounded = sample[weights[sample] <= 2]
    flagged = sample[weights[sample] == 3]
    if ref_fail[bounded].any() or (ref_words[bounded] != codewords[bounded]).any() or (ref_count[bounded] != weights[bounded]).any():
        sys.exit(f"{name}: galois disagrees on a pattern of at most two errors")
    if not ref_fail[flagged].all():
        sys.exit(f"{name}: galois decodes a pattern of three errors")

    digits = code.n // 4
    lines = []
    for i in range(len(cases)):
        if weights[i] <= 2:
            expected, fail, count, free = codewords[i], 0, int(weights[i]), 0
        elif weights[i] == 3:
            expected, fail, count, free = received[i], 1, 0, 0
        else:
            expected, fail, count, free = ref_words[i], int(ref_fail[i]), int(ref_count[i]), FLAG_FREE
        flags = (min(int(weights[i]), 15) << 4) | free | (count << 1) | fail
        lines.append(f"{flags:02x}{to_int(expected):0{digits}x}{to_int(received[i]):0{digits}x}")

    (directory / f"{name}.hex").write_text("\n".join(lines) + "\n")
    (directory / f"{name}.count").write_text(f"{len(lines)}\n")
    rows = [f"{to_int(row):0{digits}x}" for row in code.check_rows]
    (directory / f"{name}_check.hex").write_text("\n".join(rows) + "\n")

    histogram = np.bincount(np.minimum(weights, 9), minlength=10)
    print(f"{name}: {len(lines)} vectors, by error count {histogram[:9].tolist()}, "
          f"{len(sample)} decoded by galois, {int(ref_fail[sample].sum())} of them failed")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=int, default=1, help="multiplies the random counts")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    code8 = ExtendedBch(8)
    cases, misread = m8_cases(code8, rng, args.scale)
    write_vectors(code8, cases, args.out, "bch_hd_m8", rng)
    print(f"bch_hd_m8: {misread} three-error patterns that plain BCH decoding miscorrects")

    code4 = ExtendedBch(4)
    write_vectors(code4, m4_cases(code4), args.out, "bch_hd_m4", rng)


if __name__ == "__main__":
    main()
