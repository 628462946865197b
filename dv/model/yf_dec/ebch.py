# =============================================================================
# ebch.py : eBCH(256,239) component code and t=2 hard decoder
# =============================================================================

import numpy as np

N = 256
INFO = 239
BCH_PARITY = 16
GF_POLY = 0x11D
GENERATOR = 0b1_0110_1111_0110_0011  # x^16+x^14+x^13+x^11+x^10+x^9+x^8+x^6+x^5+x+1

# =============================================================================
# GF(2^8) tables
# =============================================================================
EXP = np.zeros(510, dtype=np.int64)
LOG = np.full(256, -1, dtype=np.int64)
_value = 1
for _power in range(255):
    EXP[_power] = _value
    LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= GF_POLY
EXP[255:] = EXP[:255]

# =============================================================================
# Syndrome of each component bit
# =============================================================================
# bit k < 255 is the coefficient of x^(254-k); word = S1 << 8 | S3
_power = 254 - np.arange(255)
SYNDROME_WORD = np.zeros(N, dtype=np.int64)
SYNDROME_WORD[:255] = (EXP[_power] << 8) | EXP[(3 * _power) % 255]
SYNDROME_BITS = ((SYNDROME_WORD[:, None] >> np.arange(16)) & 1).astype(np.float32)
_WEIGHTS = (1 << np.arange(16)).astype(np.int64)


def syndrome(bits):
    """Syndrome word and overall parity of hard words, last axis 256."""
    counts = bits.astype(np.float32) @ SYNDROME_BITS
    word = (counts.astype(np.int64) & 1) @ _WEIGHTS
    parity = bits.sum(axis=-1, dtype=np.int64) & 1
    return word, parity


# =============================================================================
# Decoder table
# =============================================================================
# Every syndrome of at most two errors in bits 0..254 is listed; the rest fail.
# This gives the same result as the algebraic rules (S3 = S1^3 for one error,
# two distinct locator roots for two), which test_model.py checks.
TABLE_ERRORS = np.full(1 << 16, -1, dtype=np.int64)
TABLE_FIRST = np.full(1 << 16, -1, dtype=np.int64)
TABLE_SECOND = np.full(1 << 16, -1, dtype=np.int64)
TABLE_ERRORS[0] = 0
TABLE_ERRORS[SYNDROME_WORD[:255]] = 1
TABLE_FIRST[SYNDROME_WORD[:255]] = np.arange(255)
_first, _second = np.triu_indices(255, k=1)
_word = SYNDROME_WORD[_first] ^ SYNDROME_WORD[_second]
assert np.all(TABLE_ERRORS[_word] == -1) and len(np.unique(_word)) == len(_word)
TABLE_ERRORS[_word] = 2
TABLE_FIRST[_word] = _first
TABLE_SECOND[_word] = _second


def decode_syndrome(word, parity):
    """t=2 decode from a syndrome word and the parity of all 256 bits.

    Returns (ok, first, second, extended): the bit positions to flip (-1 for
    none) and whether bit 255 is flipped.
    """
    errors = TABLE_ERRORS[word]
    extended = (parity ^ (errors & 1)) & 1
    ok = (errors >= 0) & (errors + extended <= 2)
    return ok, TABLE_FIRST[word], TABLE_SECOND[word], extended.astype(bool)


def decode_hard(bits):
    """Decode hard words (last axis 256). Returns (ok, corrected bits)."""
    word, parity = syndrome(bits)
    ok, first, second, extended = decode_syndrome(word, parity)
    flips = np.zeros(bits.shape, dtype=np.uint8)
    rows = np.nonzero(ok)
    for position in (first, second):
        valid = position[rows] >= 0
        index = tuple(axis[valid] for axis in rows)
        flips[index + (position[rows][valid],)] ^= 1
    flips[..., 255] ^= (extended & ok).astype(np.uint8)
    return ok, bits ^ flips


# =============================================================================
# Encoder
# =============================================================================
def _parity_matrix():
    matrix = np.zeros((INFO, BCH_PARITY), dtype=np.float32)
    for index in range(INFO):
        remainder = 1 << (INFO - 1 - index + BCH_PARITY)
        for degree in range(INFO - 1 + BCH_PARITY, BCH_PARITY - 1, -1):
            if remainder >> degree & 1:
                remainder ^= GENERATOR << (degree - BCH_PARITY)
        for bit in range(BCH_PARITY):
            matrix[index, bit] = remainder >> (BCH_PARITY - 1 - bit) & 1
    return matrix


PARITY_MATRIX = _parity_matrix()


def encode(info):
    """Components from the first 239 bits (last axis), uint8 of 256."""
    bch = (info.astype(np.float32) @ PARITY_MATRIX).astype(np.int64) & 1
    word = np.concatenate([info.astype(np.uint8), bch.astype(np.uint8)], axis=-1)
    extended = word.sum(axis=-1, dtype=np.int64) & 1
    return np.concatenate([word, extended[..., None].astype(np.uint8)], axis=-1)
