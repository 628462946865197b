# =============================================================================
# tx.py : braided-mode transmit model and its inverse
# =============================================================================

from functools import lru_cache

import numpy as np

# -----------------------------------------------------------------------------
# Line format
# -----------------------------------------------------------------------------
BEAT_W = 1024
SYMBOL_W = 8
PILOT_SYMBOLS = (0, 32, 64, 96)
DATA_PER_BEAT = 992
DATA_PER_QUARTER = 248

FRAME_BEATS = 1190
FRAME_HOST_BEATS = 999
FAW_W = 128
PAD_END = 832
FRAME_DATA_BITS = FRAME_BEATS * DATA_PER_BEAT
FRAME_INFO_BITS = FRAME_HOST_BEATS * BEAT_W

FAW = 0x2A6774B1_BDAD9238_5F2B9A27_8A18207F
FAW_BITS = np.array([(FAW >> i) & 1 for i in range(FAW_W)], dtype=np.uint8)

PILOT_SEED_X = 0x19E
PILOT_SEED_Y = 0x0D0

# -----------------------------------------------------------------------------
# Braided code
# -----------------------------------------------------------------------------
LANES = 2
B = 16
N = 128
INFO_PER_ROW = 111
SPAN = 21
PAIRS_PER_FRAME = 144
ROWS_PER_PAIR = 2 * B
BLOCK_ROWS_PER_FRAME = 2 * PAIRS_PER_FRAME
LANE_INFO_PER_PAIR = ROWS_PER_PAIR * INFO_PER_ROW
LANE_CODED_PER_PAIR = ROWS_PER_PAIR * N

# g(x) = x^16 + x^14 + x^13 + x^11 + x^10 + x^9 + x^8 + x^6 + x^5 + x + 1
G_POLY = sum(1 << e for e in (16, 14, 13, 11, 10, 9, 8, 6, 5, 1, 0))
BCH_PARITY = 16
BCH_INFO = 239

DATA_POSITIONS = np.array(
    [256 * (d // DATA_PER_QUARTER) + SYMBOL_W + d % DATA_PER_QUARTER for d in range(DATA_PER_BEAT)],
    dtype=np.int64,
)

PILOT_MASK_BITS = np.zeros(BEAT_W // SYMBOL_W, dtype=np.uint8)
PILOT_MASK_BITS[list(PILOT_SYMBOLS)] = 1


# =============================================================================
# Sequences
# =============================================================================
@lru_cache(maxsize=None)
def scrambler_sequence(length=FRAME_INFO_BITS):
    seq = np.ones(length, dtype=np.uint8)
    step = 28
    for n in range(31, length, step):
        end = min(n + step, length)
        seq[n:end] = seq[n - 28:end - 28] ^ seq[n - 31:end - 31]
    seq.setflags(write=False)
    return seq


def pilot_sequence(seed, length):
    seq = np.zeros(length, dtype=np.uint8)
    seq[:10] = [(seed >> i) & 1 for i in range(10)]
    for n in range(10, length):
        seq[n] = seq[n - 2] ^ seq[n - 6] ^ seq[n - 7] ^ seq[n - 10]
    return seq


@lru_cache(maxsize=None)
def pilot_bits(beats=FRAME_BEATS):
    """Line bits of the pilot symbols of one frame, shape (beats, 1024)."""
    pilots = beats * len(PILOT_SYMBOLS)
    px = pilot_sequence(PILOT_SEED_X, 2 * pilots)
    py = pilot_sequence(PILOT_SEED_Y, 2 * pilots)
    line = np.zeros((beats, BEAT_W), dtype=np.uint8)
    for q in range(pilots):
        beat, symbol = divmod(q, len(PILOT_SYMBOLS))
        base = SYMBOL_W * PILOT_SYMBOLS[symbol]
        line[beat, base + 0] = px[2 * q]
        line[beat, base + 2] = px[2 * q + 1]
        line[beat, base + 4] = py[2 * q]
        line[beat, base + 6] = py[2 * q + 1]
    line.setflags(write=False)
    return line


# =============================================================================
# Component encoder
# =============================================================================
def _poly_mod(value, modulus):
    width = modulus.bit_length()
    while value.bit_length() >= width:
        value ^= modulus << (value.bit_length() - width)
    return value


@lru_cache(maxsize=None)
def parity_matrix():
    """Row j holds x^(254-j) mod g(x) as v[239] .. v[254] (x^15 first)."""
    rows = np.zeros((BCH_INFO, BCH_PARITY), dtype=np.uint8)
    for j in range(BCH_INFO):
        rem = _poly_mod(1 << (254 - j), G_POLY)
        rows[j] = [(rem >> (BCH_PARITY - 1 - i)) & 1 for i in range(BCH_PARITY)]
    rows.setflags(write=False)
    return rows


def encode_components(message):
    """Codewords v[0..255] of eBCH(256,239) for messages v[0..238], shape (..., 239)."""
    message = np.asarray(message, dtype=np.uint8)
    parity = (message.astype(np.int32) @ parity_matrix().astype(np.int32)) & 1
    word = np.concatenate([message, parity.astype(np.uint8)], axis=-1)
    extension = word.sum(axis=-1, dtype=np.int64) & 1
    return np.concatenate([word, extension[..., None].astype(np.uint8)], axis=-1)


# =============================================================================
# Braided array
# =============================================================================
def front_part(array, row):
    """Component bits 0..127 of block row `row` for every r, shape (LANES, 16, 128).

    `array` is indexed with an offset of SPAN, so array[:, SPAN + R] is block row R.
    """
    front = np.empty((array.shape[0], B, N), dtype=np.uint8)
    for column in range(N // B):
        block_row = row - SPAN + 2 * column
        source = array[:, SPAN + block_row, :, B * column:B * (column + 1)]
        front[:, :, B * column:B * (column + 1)] = source.transpose(0, 2, 1)
    return front


class BraidedEncoder:
    """Both lanes of the braided code from block row 0, with zero rows below."""

    def __init__(self, capacity_rows):
        self.array = np.zeros((LANES, SPAN + capacity_rows, B, N), dtype=np.uint8)
        self.next_row = 0

    def encode_block_row(self, info):
        """info: (LANES, 16, 111) information bits of the next block row."""
        row = self.next_row
        message = np.concatenate([front_part(self.array, row), info], axis=-1)
        words = encode_components(message)
        self.array[:, SPAN + row] = words[..., N:]
        self.next_row += 1
        return self.array[:, SPAN + row]


# =============================================================================
# Frame mapping
# =============================================================================
def lanes_from_info(scrambled):
    """Scrambled information bits of a frame to (LANES, 288, 16, 111)."""
    lanes = np.stack([scrambled[0::2], scrambled[1::2]])
    return lanes.reshape(LANES, BLOCK_ROWS_PER_FRAME, B, INFO_PER_ROW)


def info_from_lanes(lanes):
    flat = lanes.reshape(LANES, -1)
    info = np.empty(flat.shape[1] * LANES, dtype=flat.dtype)
    info[0::2] = flat[0]
    info[1::2] = flat[1]
    return info


def fec_position(lane, coded_bit):
    """FEC data bit that carries lane coded bit n of a lane."""
    coded_bit = np.asarray(coded_bit)
    return 2 * coded_bit + (lane ^ (coded_bit & 1))


def fec_from_lanes(coded):
    """Coded bits (LANES, ...) of both lanes to FEC data bits.

    The first bit of each lane must be an even lane coded bit, as at every
    frame and beat start.
    """
    flat = coded.reshape(LANES, -1)
    fec = np.empty(flat.shape[1] * LANES, dtype=flat.dtype)
    for lane in range(LANES):
        fec[fec_position(lane, np.arange(flat.shape[1]))] = flat[lane]
    return fec


def lanes_from_fec(fec):
    """FEC data bits that start on an even lane coded bit to (LANES, count / 2)."""
    count = len(fec) // LANES
    return np.stack([fec[fec_position(lane, np.arange(count))] for lane in range(LANES)])


def lane_rows_from_fec(fec):
    return lanes_from_fec(fec).reshape(LANES, BLOCK_ROWS_PER_FRAME, B, N)


def line_from_data(data):
    line = np.zeros((len(data) // DATA_PER_BEAT, BEAT_W), dtype=data.dtype)
    line[:, DATA_POSITIONS] = data.reshape(-1, DATA_PER_BEAT)
    return line


def data_from_line(line):
    return line[:, DATA_POSITIONS].reshape(-1)


# =============================================================================
# Transmit model
# =============================================================================
class TxModel:
    """Line beats from host beats counted from the start of the transmit direction."""

    def __init__(self, frames):
        self.frames = frames
        self.encoder = BraidedEncoder(frames * BLOCK_ROWS_PER_FRAME)

    def frame(self, host):
        host = np.asarray(host, dtype=np.uint8).reshape(FRAME_HOST_BEATS, BEAT_W)
        scrambled = host.reshape(-1) ^ scrambler_sequence()
        info = lanes_from_info(scrambled)

        coded = np.empty((LANES, BLOCK_ROWS_PER_FRAME, B, N), dtype=np.uint8)
        for row in range(BLOCK_ROWS_PER_FRAME):
            coded[:, row] = self.encoder.encode_block_row(info[:, row])

        data = np.zeros(FRAME_DATA_BITS, dtype=np.uint8)
        data[:FAW_W] = FAW_BITS
        data[PAD_END:] = fec_from_lanes(coded)
        return line_from_data(data) | pilot_bits()

    def run(self, host):
        """host: (frames * 999, 1024) bits. Returns (frames * 1190, 1024) line bits."""
        host = np.asarray(host, dtype=np.uint8).reshape(self.frames, FRAME_HOST_BEATS, BEAT_W)
        return np.concatenate([self.frame(host[f]) for f in range(self.frames)])


def model_line(host, beats):
    """First `beats` line beats for the host sequence, zero filled to whole frames."""
    frames = -(-beats // FRAME_BEATS)
    padded = np.zeros((frames * FRAME_HOST_BEATS, BEAT_W), dtype=np.uint8)
    count = min(len(host), len(padded))
    padded[:count] = host[:count]
    return TxModel(frames).run(padded)[:beats]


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


def host_from_line(line):
    """Descrambled host beats read back from line beats that start with a frame.

    Returns (host, known), both (frames * 999, 1024); known marks the bits that
    the captured line beats carry.
    """
    frames, padded, known = _frames_of(line)
    host = []
    mask = []
    for f in range(frames):
        for source, out, descramble in ((padded, host, True), (known, mask, False)):
            beats = source[f * FRAME_BEATS:(f + 1) * FRAME_BEATS]
            lanes = lane_rows_from_fec(data_from_line(beats)[PAD_END:])
            info = info_from_lanes(lanes[..., :INFO_PER_ROW])
            if descramble:
                info = info ^ scrambler_sequence()
            out.append(info.reshape(FRAME_HOST_BEATS, BEAT_W))
    return np.concatenate(host), np.concatenate(mask)


def lane_arrays_from_line(line):
    """Lane arrays (LANES, rows, 16, 128) and a flag per complete block row."""
    frames, padded, known = _frames_of(line)
    arrays = []
    complete = []
    for f in range(frames):
        beats = slice(f * FRAME_BEATS, (f + 1) * FRAME_BEATS)
        arrays.append(lane_rows_from_fec(data_from_line(padded[beats])[PAD_END:]))
        mask = lane_rows_from_fec(data_from_line(known[beats])[PAD_END:])
        complete.append(mask.reshape(LANES, BLOCK_ROWS_PER_FRAME, -1).all(axis=(0, 2)))
    return np.concatenate(arrays, axis=1), np.concatenate(complete)
