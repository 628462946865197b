# =============================================================================
# channel.py : DP-16QAM AWGN channel, bit LLRs and quantiser
# =============================================================================

import numpy as np

LLR_MAX = 15
SYMBOL_ENERGY = 10.0  # per polarization, levels +-1 and +-3 in I and Q

# (sign, amplitude) of the four levels -3, -1, +1, +3
_LEVEL = np.array([-3.0, -1.0, 1.0, 3.0])
_SIGN = np.array([1, 1, 0, 0])
_AMPLITUDE = np.array([0, 1, 1, 0])


def level(sign, amplitude):
    """Gray level of one dimension from its sign and amplitude bits."""
    return (1 - 2 * sign.astype(np.float64)) * (3 - 2 * amplitude.astype(np.float64))


def noise_sigma(esn0_db):
    """Noise deviation per dimension for Es/N0 per 16QAM symbol."""
    return np.sqrt(SYMBOL_ENERGY / (2.0 * 10.0 ** (esn0_db / 10.0)))


def transmit(sign, amplitude, esn0_db, rng):
    """One received dimension per (sign, amplitude) bit pair."""
    sigma = noise_sigma(esn0_db)
    return level(sign, amplitude) + rng.normal(0.0, sigma, size=sign.shape)


def llr(received, esn0_db):
    """Exact log-MAP LLRs (sign, amplitude); positive favours 0."""
    sigma = noise_sigma(esn0_db)
    metric = -(received[..., None] - _LEVEL) ** 2 / (2.0 * sigma * sigma)
    result = []
    for bits in (_SIGN, _AMPLITUDE):
        zero = np.logaddexp.reduce(np.where(bits == 0, metric, -np.inf), axis=-1)
        one = np.logaddexp.reduce(np.where(bits == 1, metric, -np.inf), axis=-1)
        result.append(zero - one)
    return result


def quantise(value, step):
    """Five-bit LLR, value/step rounded to nearest, clipped to +-15."""
    return np.clip(np.rint(value / step), -LLR_MAX, LLR_MAX).astype(np.int32)
