# =============================================================================
# stc_dec.py : staircase t=3 word decoder and Hamming Chase decoder
# =============================================================================

import numpy as np

from . import stc

# =============================================================================
# Component code
# =============================================================================
M = 10
ORDER = (1 << M) - 1
GF_POLY = 0x409
N = stc.COMPONENT_W
K = stc.MESSAGE_W
PARITY_W = stc.PARITY_W
GENERATOR = stc.G_POLY
MINIMAL_POLYS = (0x409, 0x40F, 0x50D)
SYNDROME_W = 3 * M + 2

EXP = np.zeros(2 * ORDER, dtype=np.int64)
LOG = np.full(1 << M, -1, dtype=np.int64)
_value = 1
for _power in range(ORDER):
    EXP[_power] = _value
    LOG[_value] = _power
    _value <<= 1
    if _value & (1 << M):
        _value ^= GF_POLY
EXP[ORDER:] = EXP[:ORDER]


def gf_mul(a, b):
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    product = EXP[(LOG[np.maximum(a, 1)] + LOG[np.maximum(b, 1)]) % ORDER]
    return np.where((a == 0) | (b == 0), 0, product)


def gf_div(a, b):
    """a / b for b != 0."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    quotient = EXP[(LOG[np.maximum(a, 1)] - LOG[np.maximum(b, 1)]) % ORDER]
    return np.where(a == 0, 0, quotient)


def gf_pow(a, power):
    a = np.asarray(a, dtype=np.int64)
    return np.where(a == 0, 0, EXP[(LOG[np.maximum(a, 1)] * power) % ORDER])


# -----------------------------------------------------------------------------
# Syndrome matrix
# -----------------------------------------------------------------------------
# Columns 0-9 S1, 10-19 S3, 20-29 S5, 30 parity of even k, 31 parity of odd k.
# Bit k has locator alpha^(1021-k).
LOCATOR_EXPONENT = (N - 1) - np.arange(N)
SYNDROME_MATRIX = np.zeros((N, SYNDROME_W), dtype=np.float32)
for _slot, _power in enumerate((1, 3, 5)):
    _element = EXP[(_power * LOCATOR_EXPONENT) % ORDER]
    SYNDROME_MATRIX[:, _slot * M:(_slot + 1) * M] = (_element[:, None] >> np.arange(M)) & 1
SYNDROME_MATRIX[0::2, 3 * M] = 1
SYNDROME_MATRIX[1::2, 3 * M + 1] = 1
_FIELD_WEIGHTS = (1 << np.arange(M)).astype(np.int64)


def syndromes(words):
    """(S1, S3, S5, pe, po) of words (last axis 1022)."""
    bits = (np.asarray(words, dtype=np.float32) @ SYNDROME_MATRIX).astype(np.int64) & 1
    s1 = bits[..., 0:M] @ _FIELD_WEIGHTS
    s3 = bits[..., M:2 * M] @ _FIELD_WEIGHTS
    s5 = bits[..., 2 * M:3 * M] @ _FIELD_WEIGHTS
    return s1, s3, s5, bits[..., 3 * M], bits[..., 3 * M + 1]


def is_codeword(words):
    s1, s3, s5, even, odd = syndromes(words)
    return (s1 == 0) & (s3 == 0) & (s5 == 0) & (even == 0) & (odd == 0)


# =============================================================================
# t=3 word decoder
# =============================================================================
def locator(s1, s3, s5):
    """Peterson locator of the fewest errors up to three.

    Returns (ok, sigma1, sigma2, sigma3, degree); ok is False where no
    locator of degree three or less matches the syndromes.
    """
    s1 = np.asarray(s1, dtype=np.int64)
    s3 = np.asarray(s3, dtype=np.int64)
    s5 = np.asarray(s5, dtype=np.int64)
    cube = gf_pow(s1, 3)
    det = cube ^ s3
    single = (det == 0) & (s1 != 0) & (s5 == gf_pow(s1, 5))
    full = det != 0

    # det = S1^3 + S3 is the Peterson determinant for three errors, and the
    # same formulas give sigma3 = 0 when two errors fit
    safe_det = np.where(full, det, 1)
    sigma2 = gf_div(gf_mul(gf_mul(s1, s1), s3) ^ s5, safe_det)
    sigma3 = det ^ gf_mul(s1, sigma2)
    sigma2 = np.where(full, sigma2, 0)
    sigma3 = np.where(full, sigma3, 0)
    sigma1 = np.where(full | single, s1, 0)
    degree = np.where(sigma3 != 0, 3, np.where(sigma2 != 0, 2, np.where(single, 1, 0)))
    return full | single, sigma1, sigma2, sigma3, degree


def chien(sigma1, sigma2, sigma3):
    """Boolean root map [..., 1022]: bit k is a root when L(alpha^-(1021-k)) = 0."""
    exponent = LOCATOR_EXPONENT
    value = np.ones(np.shape(sigma1) + (N,), dtype=np.int64)
    for power, sigma in ((1, sigma1), (2, sigma2), (3, sigma3)):
        sigma = np.asarray(sigma, dtype=np.int64)[..., None]
        term = EXP[(LOG[np.maximum(sigma, 1)] - power * exponent) % ORDER]
        value ^= np.where(sigma == 0, 0, term)
    return value == 0


def decode(words, chunk=4096):
    """Decode words (n, 1022) with the t=3 rules.

    Returns (word, mask, fail, count). A fail leaves the word unchanged with
    mask 0 and count 0.
    """
    words = np.atleast_2d(np.asarray(words, dtype=np.uint8))
    count = len(words)
    mask = np.zeros(words.shape, dtype=np.uint8)
    fail = np.zeros(count, dtype=bool)
    errors = np.zeros(count, dtype=np.int64)

    s1, s3, s5, even, odd = syndromes(words)
    clean = (s1 == 0) & (s3 == 0) & (s5 == 0)
    fail[clean & ((even | odd) != 0)] = True

    busy = np.flatnonzero(~clean)
    for start in range(0, len(busy), chunk):
        rows = busy[start:start + chunk]
        ok, sigma1, sigma2, sigma3, degree = locator(s1[rows], s3[rows], s5[rows])
        roots = chien(sigma1, sigma2, sigma3)
        roots &= ok[:, None]
        found = roots.sum(axis=1)
        ok &= found == degree

        # the corrected bits must carry both parities
        ok &= (roots[:, 0::2].sum(axis=1) & 1) == even[rows]
        ok &= (roots[:, 1::2].sum(axis=1) & 1) == odd[rows]

        mask[rows[ok]] = roots[ok]
        errors[rows[ok]] = degree[ok]
        fail[rows[~ok]] = True
    return words ^ mask, mask, fail, errors


# =============================================================================
# Hamming(128,119) inner code
# =============================================================================
HAM_N = stc.HAM_N
HAM_K = stc.HAM_K
HAM_PARITY_W = stc.HAM_PARITY_W
LLR_MAX = 15
LRP = 4
PATTERNS = 1 << LRP


HAM_COLUMNS = np.array(stc.inner_columns(), dtype=np.int64)
HAM_CHECK = ((HAM_COLUMNS[:, None] >> np.arange(HAM_PARITY_W)) & 1).astype(np.float32)
_HAM_WEIGHTS = (1 << np.arange(HAM_PARITY_W)).astype(np.int64)
COLUMN_OF = np.full(1 << HAM_PARITY_W, -1, dtype=np.int64)
COLUMN_OF[HAM_COLUMNS] = np.arange(HAM_N)
PATTERN_BITS = ((np.arange(PATTERNS)[:, None] >> np.arange(LRP)) & 1).astype(bool)


def ham_syndrome(bits):
    """9-bit syndrome of words (last axis 128), bit i row i."""
    rows = (np.asarray(bits, dtype=np.float32) @ HAM_CHECK).astype(np.int64) & 1
    return rows @ _HAM_WEIGHTS


def chase(llr, fixed=True):
    """Chase decode of inner words from LLRs (n, 128).

    fixed takes five-bit LLRs with -16 read as -15, else floating-point LLRs.
    Returns (word, fail, pattern), pattern -1 on a fail.
    """
    llr = np.atleast_2d(np.asarray(llr))
    if fixed:
        llr = np.maximum(llr.astype(np.int64), -LLR_MAX)
    else:
        llr = llr.astype(np.float64)
    hard = (llr < 0).astype(np.uint8)
    reliability = np.abs(llr)

    # least reliable positions, ties to the lower index
    order = np.argsort(reliability, axis=1, kind="stable")[:, :LRP]
    weak = np.take_along_axis(reliability, order, axis=1)
    base = ham_syndrome(hard)

    flip_syndrome = np.zeros((len(llr), PATTERNS), dtype=np.int64)
    flip_metric = np.zeros((len(llr), PATTERNS), dtype=weak.dtype)
    for i in range(LRP):
        on = PATTERN_BITS[:, i]
        flip_syndrome ^= np.where(on, HAM_COLUMNS[order[:, i]][:, None], 0)
        flip_metric = flip_metric + np.where(on, weak[:, i][:, None], 0)
    syndrome = base[:, None] ^ flip_syndrome

    # toggled bit and whether the pattern had flipped it already
    column = COLUMN_OF[syndrome]
    flipped = np.zeros(column.shape, dtype=bool)
    for i in range(LRP):
        flipped |= PATTERN_BITS[:, i][None, :] & (order[:, i][:, None] == column)
    toggle_value = np.take_along_axis(reliability, np.maximum(column, 0), axis=1)
    metric = np.where(column < 0, 0, np.where(flipped, -toggle_value, toggle_value)) + flip_metric
    candidate = (syndrome == 0) | (column >= 0)

    worst = np.inf if not fixed else np.iinfo(np.int64).max
    metric = np.where(candidate, metric, worst)
    best = np.argmin(metric, axis=1)
    fail = ~candidate.any(axis=1)

    rows = np.arange(len(llr))
    word = hard.copy()
    for i in range(LRP):
        word[rows, order[:, i]] ^= PATTERN_BITS[best, i].astype(np.uint8)
    chosen = column[rows, best]
    toggle = (chosen >= 0) & ~fail
    word[rows[toggle], chosen[toggle]] ^= 1
    word[fail] = hard[fail]
    return word, fail, np.where(fail, -1, best)
