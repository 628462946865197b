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


def lane_llrs(coded, esn0_db, rng):
    """Exact LLRs of coded lane rows [..., lane, R, r, c] sent on the line.

    Lane coded bit n of both lanes shares one dimension, with lane n mod 2 on
    the sign bit and the other lane on the amplitude bit. Every row has an
    even length, so the column alone gives n mod 2.
    """
    lane_0 = coded[..., 0, :, :, :]
    lane_1 = coded[..., 1, :, :, :]
    odd = (np.arange(coded.shape[-1]) & 1).astype(bool)
    received = transmit(np.where(odd, lane_1, lane_0), np.where(odd, lane_0, lane_1), esn0_db, rng)
    sign, amplitude = llr(received, esn0_db)
    return np.stack([np.where(odd, amplitude, sign), np.where(odd, sign, amplitude)], axis=-4)
