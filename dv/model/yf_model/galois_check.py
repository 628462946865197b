# =============================================================================
# galois_check.py : codeword checks with the galois library
# =============================================================================

from functools import lru_cache

import galois
import numpy as np

from .tx import B, N, SPAN, encode_components

GF2 = galois.GF(2)


@lru_cache(maxsize=None)
def field():
    return galois.GF(2**8, irreducible_poly="x^8 + x^4 + x^3 + x^2 + 1")


@lru_cache(maxsize=None)
def generator():
    """g(x) as the product of the minimal polynomials of alpha and alpha^3."""
    gf = field()
    alpha = gf(2)
    product = alpha.minimal_poly() * (alpha**3).minimal_poly()
    stated = galois.Poly.Degrees([16, 14, 13, 11, 10, 9, 8, 6, 5, 1, 0])
    if product != stated:
        raise AssertionError("g(x) of the specification is not m1(x) m3(x): %s" % product)
    return product


def syndromes(words):
    """v(alpha) and v(alpha^3) of every component, words (n, 256)."""
    gf = field()
    alpha = gf(2)
    exponents = np.arange(254, -1, -1)
    powers = np.stack([alpha ** exponents, (alpha**3) ** exponents], axis=1)
    return gf(np.asarray(words[:, :255], dtype=np.int64)) @ powers


def check_components(words, sample_division=64, rng=None):
    """Failing component indices: nonzero syndrome, odd weight or g(x) not dividing."""
    words = np.asarray(words, dtype=np.uint8)
    g = generator()
    bad = set()
    syn = syndromes(words)
    bad.update(np.flatnonzero(np.any(syn != 0, axis=1)).tolist())
    bad.update(np.flatnonzero(words.sum(axis=1) & 1).tolist())

    rng = rng or np.random.default_rng(1)
    picks = rng.choice(len(words), size=min(sample_division, len(words)), replace=False)
    for index in picks:
        if galois.Poly(GF2(words[index, :255]), field=GF2) % g != galois.Poly.Zero(GF2):
            bad.add(int(index))
    return sorted(bad)


def components_from_array(array, complete):
    """Every component (R, r) whose block rows are all captured.

    array: (lanes, rows, 16, 128) from block row 0; complete: flag per block row.
    Returns (words, labels) with labels (lane, R, r).
    """
    lanes, rows = array.shape[:2]
    padded = np.zeros((lanes, SPAN + rows, B, N), dtype=np.uint8)
    padded[:, SPAN:] = array
    have = np.concatenate([np.ones(SPAN, dtype=bool), np.asarray(complete, dtype=bool)])

    words = []
    labels = []
    for row in range(rows):
        sources = [row + 2 * column for column in range(N // B)] + [SPAN + row]
        if not all(have[s] for s in sources):
            continue
        word = np.empty((lanes, B, 2 * N), dtype=np.uint8)
        for column in range(N // B):
            block = padded[:, row + 2 * column, :, B * column:B * (column + 1)]
            word[:, :, B * column:B * (column + 1)] = block.transpose(0, 2, 1)
        word[:, :, N:] = padded[:, SPAN + row]
        words.append(word.reshape(-1, 2 * N))
        labels.extend((lane, row, r) for lane in range(lanes) for r in range(B))
    if not words:
        return np.zeros((0, 2 * N), dtype=np.uint8), []
    return np.concatenate(words), labels


def check_encoder(count=200, seed=7):
    """Compare the model encoder with galois polynomial division on random messages."""
    g = generator()
    rng = np.random.default_rng(seed)
    messages = rng.integers(0, 2, size=(count, 239), dtype=np.uint8)
    messages[0] = 0
    messages[1] = 0
    messages[1, 238] = 1
    words = encode_components(messages)
    shift = galois.Poly.Degrees([16])
    failures = 0
    for message, word in zip(messages, words):
        remainder = (galois.Poly(GF2(message), field=GF2) * shift) % g
        parity = np.zeros(16, dtype=np.uint8)
        coeffs = np.asarray(remainder.coeffs, dtype=np.uint8)
        parity[16 - len(coeffs):] = coeffs
        expected = np.concatenate([message, parity, [(message.sum() + parity.sum()) & 1]])
        failures += int(not np.array_equal(expected, word))
    bad = check_components(words, sample_division=count)
    return failures + len(bad)
