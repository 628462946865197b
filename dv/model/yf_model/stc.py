# =============================================================================
# stc.py : staircase transmit model and its inverse
# =============================================================================

from functools import lru_cache

import numpy as np

from .tx import (
    BEAT_W,
    DATA_PER_BEAT,
    FAW_BITS,
    FAW_W,
    data_from_line,
    line_from_data,
    pilot_bits,
    scrambler_sequence,
)

# -----------------------------------------------------------------------------
# Staircase code
# -----------------------------------------------------------------------------
ROWS = 512
COLUMNS = 510
INFO_COLUMNS = 478
PARITY_W = 32
ZERO_ROWS = 2
COMPONENT_W = ROWS + COLUMNS
MESSAGE_W = COMPONENT_W - PARITY_W
BLOCK_BITS = ROWS * COLUMNS
BLOCK_INFO_BITS = ROWS * INFO_COLUMNS

# g(x) = m1(x) m3(x) m5(x) (x^2 + 1)
G_POLY = 0x1_120D_555F

# -----------------------------------------------------------------------------
# Inner code
# -----------------------------------------------------------------------------
HAM_N = 128
HAM_K = 119
HAM_PARITY_W = HAM_N - HAM_K

# -----------------------------------------------------------------------------
# Frame
# -----------------------------------------------------------------------------
FRAME_BEATS = 2268
FRAME_HOST_BEATS = 1912
BLOCKS_PER_FRAME = 8
PAD_BITS = 2584
INNER_WORDS = 17576
FRAME_DATA_BITS = FRAME_BEATS * DATA_PER_BEAT
FRAME_INFO_BITS = FRAME_HOST_BEATS * BEAT_W
STAIRCASE_BITS = BLOCKS_PER_FRAME * BLOCK_BITS
FEC_START = FAW_W

assert FRAME_INFO_BITS == BLOCKS_PER_FRAME * BLOCK_INFO_BITS
assert INNER_WORDS * HAM_K == STAIRCASE_BITS + PAD_BITS
assert FEC_START + INNER_WORDS * HAM_N == FRAME_DATA_BITS


# =============================================================================
# Component encoder
# =============================================================================
@lru_cache(maxsize=None)
def parity_matrix():
    """Row j holds x^(1021-j) mod g(x) as v[990] .. v[1021] (x^31 first)."""
    rows = np.zeros((MESSAGE_W, PARITY_W), dtype=np.uint8)
    remainder = 1 << PARITY_W
    remainder ^= G_POLY
    for j in range(MESSAGE_W - 1, -1, -1):
        rows[j] = [(remainder >> (PARITY_W - 1 - i)) & 1 for i in range(PARITY_W)]
        remainder <<= 1
        if remainder >> PARITY_W:
            remainder ^= G_POLY
    rows.setflags(write=False)
    return rows


def encode_components(message):
    """Codewords v[0..1021] for messages v[0..989], shape (..., 990)."""
    message = np.asarray(message, dtype=np.uint8)
    parity = (message.astype(np.int32) @ parity_matrix().astype(np.int32)) & 1
    return np.concatenate([message, parity.astype(np.uint8)], axis=-1)


def front_part(previous):
    """Component bits 0..511 of every row: the transpose of B(i-1) below two zero rows."""
    front = np.zeros((ROWS, ROWS), dtype=np.uint8)
    front[ZERO_ROWS:] = previous.T[:ROWS - ZERO_ROWS]
    return front


class StaircaseEncoder:
    """Blocks B(0), B(1), ... from a zero B(-1)."""

    def __init__(self):
        self.previous = np.zeros((ROWS, COLUMNS), dtype=np.uint8)
        self.next_block = 0

    def encode_block(self, info):
        """info: (512, 478) information bits of the next block."""
        message = np.concatenate([front_part(self.previous), info], axis=-1)
        block = encode_components(message)[:, ROWS:]
        self.previous = block
        self.next_block += 1
        return block


# =============================================================================
# Inner code
# =============================================================================
@lru_cache(maxsize=None)
def inner_columns():
    """h[j] of the check matrix, 128 values."""
    top = 1 << (HAM_PARITY_W - 1)
    odd = [value for value in range(top, 1 << HAM_PARITY_W) if bin(value).count("1") % 2 and bin(value).count("1") >= 3]
    return tuple(odd[:HAM_K] + [1 << i for i in range(HAM_PARITY_W)])


@lru_cache(maxsize=None)
def inner_parity_matrix():
    """Row j holds bits 0..8 of h[j] for j < 119."""
    columns = inner_columns()[:HAM_K]
    rows = np.array([[(h >> i) & 1 for i in range(HAM_PARITY_W)] for h in columns], dtype=np.uint8)
    rows.setflags(write=False)
    return rows


def encode_inner(message):
    """Hamming(128,119) codewords for messages (..., 119)."""
    message = np.asarray(message, dtype=np.uint8)
    parity = (message.astype(np.int32) @ inner_parity_matrix().astype(np.int32)) & 1
    return np.concatenate([message, parity.astype(np.uint8)], axis=-1)


# =============================================================================
# Transmit model
# =============================================================================
class StcModel:
    """Staircase line beats from host beats counted from the start of the transmit direction."""

    def __init__(self, frames):
        self.frames = frames
        self.encoder = StaircaseEncoder()

    def frame(self, host):
        host = np.asarray(host, dtype=np.uint8).reshape(FRAME_HOST_BEATS, BEAT_W)
        scrambled = host.reshape(-1) ^ scrambler_sequence(FRAME_INFO_BITS)
        info = scrambled.reshape(BLOCKS_PER_FRAME, ROWS, INFO_COLUMNS)

        staircase = np.zeros(STAIRCASE_BITS + PAD_BITS, dtype=np.uint8)
        for block in range(BLOCKS_PER_FRAME):
            coded = self.encoder.encode_block(info[block])
            staircase[block * BLOCK_BITS:(block + 1) * BLOCK_BITS] = coded.reshape(-1)

        data = np.zeros(FRAME_DATA_BITS, dtype=np.uint8)
        data[:FAW_W] = FAW_BITS
        data[FEC_START:] = encode_inner(staircase.reshape(INNER_WORDS, HAM_K)).reshape(-1)
        return line_from_data(data) | pilot_bits(FRAME_BEATS)

    def run(self, host):
        """host: (frames * 1912, 1024) bits. Returns (frames * 2268, 1024) line bits."""
        host = np.asarray(host, dtype=np.uint8).reshape(self.frames, FRAME_HOST_BEATS, BEAT_W)
        return np.concatenate([self.frame(host[f]) for f in range(self.frames)])


def model_line(host, beats):
    """First `beats` line beats for the host sequence, zero filled to whole frames."""
    frames = -(-beats // FRAME_BEATS)
    padded = np.zeros((frames * FRAME_HOST_BEATS, BEAT_W), dtype=np.uint8)
    count = min(len(host), len(padded))
    padded[:count] = host[:count]
    return StcModel(frames).run(padded)[:beats]


# =============================================================================
# Inverse
# =============================================================================
def _frames_of(line):
    """Line beats zero filled to whole frames, with a mask of the captured bits."""
    frames = -(-len(line) // FRAME_BEATS)
    padded = np.zeros((frames * FRAME_BEATS, BEAT_W), dtype=np.uint8)
    padded[:len(line)] = line
    known = np.zeros_like(padded)
    known[:len(line)] = 1
    return frames, padded, known


def inner_words_from_line(line):
    """Inner codewords (frames, 17576, 128) of line beats that start with a frame, with a mask."""
    frames, padded, known = _frames_of(line)
    words = []
    masks = []
    for source, out in ((padded, words), (known, masks)):
        for f in range(frames):
            data = data_from_line(source[f * FRAME_BEATS:(f + 1) * FRAME_BEATS])
            out.append(data[FEC_START:].reshape(INNER_WORDS, HAM_N))
    return np.stack(words), np.stack(masks)


def blocks_from_line(line):
    """Blocks (count, 512, 510) from block 0, a flag per complete block and the pad bits per frame."""
    words, masks = inner_words_from_line(line)
    staircase = words[..., :HAM_K].reshape(len(words), -1)
    known = masks[..., :HAM_K].reshape(len(masks), -1)
    blocks = staircase[:, :STAIRCASE_BITS].reshape(-1, ROWS, COLUMNS)
    complete = known[:, :STAIRCASE_BITS].reshape(-1, BLOCK_BITS).all(axis=1)
    pad = np.where(known[:, STAIRCASE_BITS:], staircase[:, STAIRCASE_BITS:], 0)
    return blocks, complete, pad


def host_from_line(line):
    """Descrambled host beats read back from line beats that start with a frame.

    Returns (host, known), both (frames * 1912, 1024); known marks the bits that
    the captured line beats carry.
    """
    words, masks = inner_words_from_line(line)
    host = []
    mask = []
    for f in range(len(words)):
        for source, out, descramble in ((words[f], host, True), (masks[f], mask, False)):
            staircase = source[:, :HAM_K].reshape(-1)[:STAIRCASE_BITS]
            info = staircase.reshape(BLOCKS_PER_FRAME, ROWS, COLUMNS)[..., :INFO_COLUMNS].reshape(-1)
            if descramble:
                info = info ^ scrambler_sequence(FRAME_INFO_BITS)
            out.append(info.reshape(FRAME_HOST_BEATS, BEAT_W))
    return np.concatenate(host), np.concatenate(mask)
