# =============================================================================
# rx_channel.py : line LLRs over DP-16QAM with AWGN
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from yf_dec import channel  # noqa: E402

LLR_MAX = 15
LLR_STEP = 0.5

_LEVEL = np.array([-3.0, -1.0, 1.0, 3.0])
_SIGN = np.array([1, 1, 0, 0])
_AMPLITUDE = np.array([0, 1, 1, 0])


def clean_llrs(bits):
    """Certain LLRs, +15 for a 0 bit and -15 for a 1 bit."""
    return (LLR_MAX * (1 - 2 * np.asarray(bits, dtype=np.int8))).astype(np.int8)


def _max_log(received, esn0_db):
    sigma = channel.noise_sigma(esn0_db)
    metric = -(received[..., None] - _LEVEL) ** 2 / (2.0 * sigma * sigma)
    result = []
    for bits in (_SIGN, _AMPLITUDE):
        zero = np.where(bits == 0, metric, -np.inf).max(axis=-1)
        one = np.where(bits == 1, metric, -np.inf).max(axis=-1)
        result.append(zero - one)
    return result


def awgn_llrs(bits, esn0_db, rng, metric="exact", step=LLR_STEP):
    """Quantised LLRs of line bits sent over DP-16QAM at Es/N0 per polarization.

    Line bits 2k and 2k+1 are the sign and the amplitude bit of one dimension,
    so every beat maps onto 512 dimensions in place.
    """
    bits = np.asarray(bits, dtype=np.uint8)
    shape = bits.shape
    flat = bits.reshape(-1, 2)
    received = channel.transmit(flat[:, 0], flat[:, 1], esn0_db, rng)
    if metric == "exact":
        sign, amplitude = channel.llr(received, esn0_db)
    elif metric == "maxlog":
        sign, amplitude = _max_log(received, esn0_db)
    else:
        raise ValueError("unknown LLR metric %s" % metric)
    llr = np.stack([sign, amplitude], axis=-1).reshape(shape)
    return channel.quantise(llr, step).astype(np.int8)


def random_llrs(shape, rng, low=-16):
    """Uniform five-bit LLRs, including -16 when low is -16."""
    return rng.integers(low, LLR_MAX + 1, size=shape, dtype=np.int8)
