# =============================================================================
# inject.py : transmit error injector model
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import tx

LANES = 32
LANE_W = 32
LANE_KEY = 0x9E3779B9
BASE_MIN = 32
SPREAD_MAX = 23
MASK32 = 0xFFFFFFFF

# first data bit of the FEC data of the first beat of a frame, and frame length
FEC_FIRST = {"braided": tx.PAD_END, "staircase": tx.FAW_W}
FRAME_BEATS = {"braided": tx.FRAME_BEATS, "staircase": 2268}


@dataclass
class InjectConfig:
    base: int
    spread: int
    seed: int

    @classmethod
    def from_words(cls, rate_word, seed_word):
        return cls(rate_word & 0xFFFFFF, (rate_word >> 24) & 0x1F, seed_word & MASK32)

    @property
    def effective_base(self):
        return max(self.base, BASE_MIN)

    @property
    def effective_spread(self):
        return min(self.spread, SPREAD_MAX)

    @property
    def mean_gap(self):
        return self.effective_base + (2 ** self.effective_spread - 1) / 2

    @property
    def rate(self):
        return 1.0 / self.mean_gap


def xorshift(x):
    y = x ^ ((x << 13) & MASK32)
    y ^= y >> 17
    return y ^ ((y << 5) & MASK32)


def lane_state(config, lane):
    """State x[0] of a lane after a restart."""
    return config.seed ^ ((lane * LANE_KEY) & MASK32)


def fixed_lanes(config):
    """Lanes whose gaps are all GAP_BASE: every lane without spread, else those whose state is 0."""
    if config.effective_spread == 0:
        return list(range(LANES))
    return [lane for lane in range(LANES) if lane_state(config, lane) == 0]


def lane_positions(config, lane, length):
    """Lane bit positions below `length` that the lane inverts, in order."""
    base = config.effective_base
    mask = 2 ** config.effective_spread - 1
    state = lane_state(config, lane)
    positions = []
    position = 0
    while True:
        position += base + (state & mask)
        if position >= length:
            return positions
        positions.append(position)
        state = xorshift(state)


def protected_bits(mode="braided"):
    """Line bits never inverted: (pilot mask of every beat, extra mask of a first beat)."""
    pilots = np.zeros(tx.BEAT_W, dtype=bool)
    for symbol in tx.PILOT_SYMBOLS:
        pilots[tx.SYMBOL_W * symbol:tx.SYMBOL_W * (symbol + 1)] = True
    header = np.zeros(tx.BEAT_W, dtype=bool)
    header[tx.DATA_POSITIONS[:FEC_FIRST[mode]]] = True
    return pilots, header


def flip_mask(config, beats, first_beat, mode="braided"):
    """Inversions of `beats` line beats from a restart, shape (beats, 1024).

    first_beat holds one flag per beat, set for the first beat of a frame.
    Returns (mask, drawn) where drawn counts every position, skipped or not.
    """
    drawn = np.zeros((beats, tx.BEAT_W), dtype=np.uint8)
    for lane in range(LANES):
        for position in lane_positions(config, lane, beats * LANE_W):
            beat, bit = divmod(position, LANE_W)
            drawn[beat, LANE_W * lane + bit] = 1
    pilots, header = protected_bits(mode)
    keep = np.tile(~pilots, (beats, 1))
    keep[np.asarray(first_beat, dtype=bool)] &= ~header
    return drawn & keep.astype(np.uint8), drawn


def lane_columns(lanes):
    """Line bits of the given lanes, as a mask of one beat."""
    columns = np.zeros(tx.BEAT_W, dtype=bool)
    for lane in lanes:
        columns[LANE_W * lane:LANE_W * (lane + 1)] = True
    return columns


def eligible_bits(beats, first_beat, mode="braided", lanes=range(LANES)):
    """Number of line bits of the given lanes that the injector may invert in the given beats."""
    pilots, header = protected_bits(mode)
    columns = lane_columns(lanes)
    first = int(np.count_nonzero(np.asarray(first_beat, dtype=bool)))
    return (beats * int((~pilots & columns).sum())
            - first * int((header & ~pilots & columns).sum()))


def rate_bound(config, bits, sigmas=4.0):
    """Inversions expected over `bits` eligible bits and the allowed deviation.

    The gaps are bounded, so the count varies less than a Poisson count of
    the same mean, and a Poisson bound is safe.
    """
    mean = bits * config.rate
    return mean, sigmas * np.sqrt(mean) + 2.0
