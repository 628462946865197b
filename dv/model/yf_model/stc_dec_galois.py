#!/usr/bin/env python3
# =============================================================================
# stc_dec_galois.py : staircase component decoder against galois
# =============================================================================

import argparse
import os
import sys
from functools import lru_cache

import galois
import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from yf_model import stc, stc_dec  # noqa: E402

# one leading zero makes a component a word of the full-length BCH(1023,993) code
FULL_N = stc_dec.ORDER
SHORTENED = FULL_N - stc_dec.N


@lru_cache(maxsize=None)
def field():
    return galois.GF(2**stc_dec.M, irreducible_poly="x^10 + x^3 + 1")


@lru_cache(maxsize=None)
def bch():
    gf = field()
    return galois.BCH(FULL_N, FULL_N - 3 * stc_dec.M, extension_field=gf, alpha=gf(2))


def check_code():
    """Generator and minimal polynomials of the specification, built in galois."""
    gf = field()
    alpha = gf(2)
    minimal = [(alpha**power).minimal_poly() for power in (1, 3, 5)]
    problems = []
    for poly, stated in zip(minimal, stc_dec.MINIMAL_POLYS):
        if int(poly) != stated:
            problems.append(f"minimal polynomial {poly} is not 0x{stated:x}")
    product = minimal[0] * minimal[1] * minimal[2]
    if bch().generator_poly != product:
        problems.append("galois BCH(1023,993) generator is not m1 m3 m5")
    generator = product * galois.Poly([1, 0, 1])
    if int(generator) != stc_dec.GENERATOR:
        problems.append(f"g(x) = {generator} is not 0x{stc_dec.GENERATOR:x}")
    return problems


def encode(messages):
    """Systematic components by polynomial division in galois."""
    generator = galois.Poly.Int(stc_dec.GENERATOR)
    words = []
    for message in np.atleast_2d(messages):
        shifted = galois.Poly(list(message) + [0] * stc_dec.PARITY_W, field=galois.GF2)
        remainder = (shifted % generator).coeffs
        parity = np.zeros(stc_dec.PARITY_W, dtype=np.uint8)
        parity[stc_dec.PARITY_W - len(remainder):] = np.asarray(remainder, dtype=np.uint8)
        words.append(np.concatenate([np.asarray(message, dtype=np.uint8), parity]))
    return np.array(words, dtype=np.uint8)


def syndromes(words):
    """v(alpha), v(alpha^3), v(alpha^5) in galois and the two parities."""
    gf = field()
    alpha = gf(2)
    exponents = np.arange(stc_dec.N - 1, -1, -1)
    powers = np.stack([(alpha**p) ** exponents for p in (1, 3, 5)], axis=1)
    words = np.atleast_2d(np.asarray(words, dtype=np.int64))
    values = np.asarray(gf(words) @ powers, dtype=np.int64)
    return values[:, 0], values[:, 1], values[:, 2], words[:, 0::2].sum(axis=1) & 1, \
        words[:, 1::2].sum(axis=1) & 1


def decode(words):
    """Reference decode: galois BCH(1023,993), then the shortening and parity rules.

    Returns (word, fail, count) like stc_dec.decode.
    """
    words = np.atleast_2d(np.asarray(words, dtype=np.uint8))
    full = np.concatenate([np.zeros((len(words), SHORTENED), dtype=np.uint8), words], axis=1)
    decoded, errors = bch().decode(galois.GF2(full), output="codeword", errors=True)
    decoded = np.asarray(decoded, dtype=np.uint8)
    errors = np.atleast_1d(errors)

    out = words.copy()
    fail = errors < 0
    count = np.where(fail, 0, errors)
    for i in np.flatnonzero(~fail):
        mask = decoded[i] ^ full[i]
        if mask[:SHORTENED].any():
            fail[i] = True
            count[i] = 0
            continue
        mask = mask[SHORTENED:]
        corrected = words[i] ^ mask
        if (corrected[0::2].sum() & 1) or (corrected[1::2].sum() & 1):
            fail[i] = True
            count[i] = 0
            continue
        out[i] = corrected
    return out, fail, count


def compare(words, label):
    """Model and galois decode of the same words; returns mismatch messages."""
    model_word, _, model_fail, model_count = stc_dec.decode(words)
    ref_word, ref_fail, ref_count = decode(words)
    bad = (model_fail != ref_fail) | (model_count != ref_count) | (model_word != ref_word).any(axis=1)
    return [f"{label}: word {i} model fail {model_fail[i]} count {model_count[i]}, "
            f"galois fail {ref_fail[i]} count {ref_count[i]}" for i in np.flatnonzero(bad)]


# =============================================================================
# Self-check
# =============================================================================
def patterns(rng, weight, count):
    errors = np.zeros((count, stc_dec.N), dtype=np.uint8)
    for row in errors:
        row[rng.choice(stc_dec.N, weight, replace=False)] = 1
    return errors


def self_check(rng, random_count, galois_count, exhaustive, log=print):
    problems = check_code()

    messages = rng.integers(0, 2, (64, stc_dec.K), dtype=np.uint8)
    codewords = stc.encode_components(messages)
    if (encode(messages[:8]) != codewords[:8]).any():
        problems.append("staircase encoder differs from galois polynomial division")
    if not stc_dec.is_codeword(codewords).all():
        problems.append("staircase encoder gives a word with a non-zero syndrome")

    # syndromes of random words
    words = rng.integers(0, 2, (64, stc_dec.N), dtype=np.uint8)
    for mine, theirs in zip(stc_dec.syndromes(words), syndromes(words)):
        if (mine != theirs).any():
            problems.append("model syndromes differ from galois")
            break

    def pick(count):
        return codewords[rng.integers(len(codewords), size=count)]

    # up to three errors: the injected pattern comes back
    for weight in range(4):
        errors = patterns(rng, weight, random_count)
        sent = pick(random_count)
        word, mask, fail, count = stc_dec.decode(sent ^ errors)
        wrong = fail | (count != weight) | (mask != errors).any(axis=1)
        log(f"{weight} errors: {random_count} random patterns, {int(wrong.sum())} not corrected")
        if wrong.any():
            problems.append(f"{int(wrong.sum())} patterns of {weight} errors not corrected")

    if exhaustive:
        first, second = np.triu_indices(stc_dec.N, k=1)
        wrong = 0
        for start in range(0, len(first), 20000):
            rows = slice(start, start + 20000)
            errors = np.zeros((len(first[rows]), stc_dec.N), dtype=np.uint8)
            index = np.arange(len(errors))
            errors[index, first[rows]] = 1
            errors[index, second[rows]] = 1
            _, mask, fail, count = stc_dec.decode(errors)
            wrong += int((fail | (count != 2) | (mask != errors).any(axis=1)).sum())
        _, mask, fail, count = stc_dec.decode(np.eye(stc_dec.N, dtype=np.uint8))
        wrong += int((fail | (count != 1) | (mask != np.eye(stc_dec.N, dtype=np.uint8)).any(axis=1)).sum())
        log(f"every pattern of one and two errors: {stc_dec.N + len(first)} patterns, {wrong} not corrected")
        if wrong:
            problems.append(f"{wrong} patterns of one or two errors not corrected")

    # minimum distance 8, so no four-error pattern may be decoded
    errors = patterns(rng, 4, random_count)
    _, _, fail, _ = stc_dec.decode(pick(random_count) ^ errors)
    log(f"4 errors: {random_count} random patterns, {int((~fail).sum())} decoded")
    if not fail.all():
        problems.append(f"{int((~fail).sum())} four-error patterns decoded")

    # five and more may miscorrect, but only onto a codeword
    for weight in range(5, 9):
        word, _, fail, _ = stc_dec.decode(pick(random_count) ^ patterns(rng, weight, random_count))
        bad = ~fail & ~stc_dec.is_codeword(word)
        log(f"{weight} errors: {random_count} random patterns, {int((~fail).sum())} decoded, "
            f"{int(bad.sum())} of them not a codeword")
        if bad.any():
            problems.append(f"{int(bad.sum())} decodes of {weight} errors are not codewords")

    # galois decodes a sample of every class
    sample = np.concatenate([pick(galois_count) ^ patterns(rng, weight, galois_count)
                             for weight in range(0, 9)])
    mismatches = compare(sample, "galois sample")
    log(f"galois decode: {len(sample)} words of 0 to 8 errors, {len(mismatches)} differ from the model")
    problems += mismatches[:20]
    return problems


def main():
    parser = argparse.ArgumentParser(description="Staircase component decoder against galois")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=20000, help="random patterns per class")
    parser.add_argument("--galois", type=int, default=40, help="galois decodes per class")
    parser.add_argument("--exhaustive", action="store_true", help="every one- and two-error pattern")
    arguments = parser.parse_args()
    problems = self_check(np.random.default_rng(arguments.seed), arguments.random,
                          arguments.galois, arguments.exhaustive)
    for problem in problems:
        print(f"FAIL: {problem}")
    print("stc_dec: PASS" if not problems else f"stc_dec: {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
