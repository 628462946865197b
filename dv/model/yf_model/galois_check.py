# =============================================================================
# galois_check.py : codeword checks with the galois library
# =============================================================================

from functools import lru_cache

import galois
import numpy as np

from . import stc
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


# =============================================================================
# Staircase code
# =============================================================================
STC_COMPONENT_W = 1022
STC_ROWS = 512
STC_ZERO_ROWS = 2
HAM_N = 128
HAM_K = 119
HAM_PARITY_W = 9


@lru_cache(maxsize=None)
def stc_field():
    return galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")


@lru_cache(maxsize=None)
def stc_generator():
    """g(x) as m1(x) m3(x) m5(x) (x^2 + 1) from the minimal polynomials of alpha, alpha^3 and alpha^5."""
    alpha = stc_field()(2)
    minimal = [(alpha**power).minimal_poly() for power in (1, 3, 5)]
    for power, poly, stated in zip((1, 3, 5), minimal, (0x409, 0x40F, 0x50D)):
        if poly != galois.Poly.Int(stated):
            raise AssertionError("m%d(x) of the specification is not %s" % (power, poly))
    product = minimal[0] * minimal[1] * minimal[2] * galois.Poly.Degrees([2, 0])
    if product != galois.Poly.Int(0x1_120D_555F):
        raise AssertionError("g(x) of the specification is not m1 m3 m5 (x^2 + 1): %s" % product)
    return product


def stc_syndromes(words):
    """v(alpha), v(alpha^3) and v(alpha^5) of every component, words (n, 1022)."""
    gf = stc_field()
    alpha = gf(2)
    exponents = np.arange(STC_COMPONENT_W - 1, -1, -1)
    powers = np.stack([(alpha**power) ** exponents for power in (1, 3, 5)], axis=1)
    return gf(np.asarray(words, dtype=np.int64)) @ powers


def stc_check_components(words, sample_division=16, rng=None):
    """Failing component indices: a nonzero BCH syndrome, an odd parity row or g(x) not dividing."""
    words = np.asarray(words, dtype=np.uint8)
    if not len(words):
        return []
    g = stc_generator()
    bad = set()
    bad.update(np.flatnonzero(np.any(stc_syndromes(words) != 0, axis=1)).tolist())
    bad.update(np.flatnonzero(words[:, 0::2].sum(axis=1) & 1).tolist())
    bad.update(np.flatnonzero(words[:, 1::2].sum(axis=1) & 1).tolist())

    rng = rng or np.random.default_rng(1)
    picks = rng.choice(len(words), size=min(sample_division, len(words)), replace=False)
    for index in picks:
        if galois.Poly(GF2(words[index]), field=GF2) % g != galois.Poly.Zero(GF2):
            bad.add(int(index))
    return sorted(bad)


def stc_components_from_blocks(blocks, complete):
    """Every component (i, r) whose blocks B(i-1) and B(i) are both captured.

    blocks: (count, 512, 510) from block 0, which follows a zero B(-1).
    Returns (words, labels) with labels (i, r).
    """
    words = []
    labels = []
    for index in range(len(blocks)):
        if not complete[index] or (index > 0 and not complete[index - 1]):
            continue
        word = np.zeros((STC_ROWS, STC_COMPONENT_W), dtype=np.uint8)
        if index > 0:
            word[STC_ZERO_ROWS:, :STC_ROWS] = blocks[index - 1][:, :STC_ROWS - STC_ZERO_ROWS].T
        word[:, STC_ROWS:] = blocks[index]
        words.append(word)
        labels.extend((index, row) for row in range(STC_ROWS))
    if not words:
        return np.zeros((0, STC_COMPONENT_W), dtype=np.uint8), []
    return np.concatenate(words), labels


@lru_cache(maxsize=None)
def inner_check_matrix():
    """The 9 x 128 check matrix H of the inner code."""
    top = 1 << (HAM_PARITY_W - 1)
    odd = [value for value in range(1 << HAM_PARITY_W)
           if value & top and bin(value).count("1") % 2 == 1 and bin(value).count("1") >= 3]
    columns = odd[:HAM_K] + [1 << row for row in range(HAM_PARITY_W)]
    if columns[:5] != [259, 261, 262, 265, 266] or columns[HAM_K - 3:HAM_K] != [491, 493, 494]:
        raise AssertionError("inner check matrix columns differ from the examples of the specification")
    if len(set(columns)) != HAM_N:
        raise AssertionError("inner check matrix columns are not distinct")
    return GF2(np.array([[(column >> row) & 1 for column in columns] for row in range(HAM_PARITY_W)], dtype=np.uint8))


def inner_check_words(words):
    """Failing inner codeword indices: a nonzero syndrome, words (n, 128)."""
    words = np.asarray(words, dtype=np.uint8)
    if not len(words):
        return []
    syndromes = GF2(words) @ inner_check_matrix().T
    return np.flatnonzero(np.any(syndromes != 0, axis=1)).tolist()


def check_stc_encoder(count=48, seed=11):
    """Compare the model's staircase and inner encoders with galois on random messages."""
    g = stc_generator()
    rng = np.random.default_rng(seed)
    messages = rng.integers(0, 2, size=(count, STC_COMPONENT_W - 32), dtype=np.uint8)
    messages[0] = 0
    messages[1] = 0
    messages[1, -1] = 1
    words = stc.encode_components(messages)
    shift = galois.Poly.Degrees([32])
    failures = 0
    for message, word in zip(messages, words):
        remainder = (galois.Poly(GF2(message), field=GF2) * shift) % g
        parity = np.zeros(32, dtype=np.uint8)
        coeffs = np.asarray(remainder.coeffs, dtype=np.uint8)
        parity[32 - len(coeffs):] = coeffs
        failures += int(not np.array_equal(np.concatenate([message, parity]), word))
    failures += len(stc_check_components(words, sample_division=count))

    inner = rng.integers(0, 2, size=(4 * count, HAM_K), dtype=np.uint8)
    inner[0] = 0
    coded = stc.encode_inner(inner)
    parity = (inner_check_matrix()[:, :HAM_K] @ GF2(inner).T).T
    failures += int(not np.array_equal(coded[:, HAM_K:], np.asarray(parity, dtype=np.uint8)))
    failures += len(inner_check_words(coded))
    return failures
