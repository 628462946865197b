# =============================================================================
# braid.py : braided lane encoder and windowed iterative decoder
# =============================================================================

import numpy as np

from . import channel, ebch, siso

B = 16
N = 128
COLUMNS = N // B
SPAN = 21
INFO_COLUMNS = 111
ROW_BITS = B * N
STAGE_LAG = 20
SOFT_STAGES = 3
STAGES = 5
DEFAULT_SCALES = (8, 10, 12)

# =============================================================================
# Component geometry
# =============================================================================
# Lane arrays are [lane, SPAN + block row, row, column]; block rows below 0
# sit in the first SPAN rows and stay zero.
_bit = np.arange(ebch.N)
_front = _bit < N
_block_column = np.where(_front, _bit // B, 0)
_row_delta = np.where(_front, -SPAN + 2 * _block_column, 0)
_row = np.where(_front, _bit % B, 0)[None, :] + np.where(_front, 0, 1)[None, :] * np.arange(B)[:, None]
_column = np.where(_front, B * _block_column, _bit - N)[None, :] + \
    np.where(_front, 1, 0)[None, :] * np.arange(B)[:, None]
OFFSET = ((_row_delta[None, :] + SPAN) * B + _row) * N + _column  # [row, bit] at block row 0
OWN_ROLE = np.where(_front, 1, 0)  # 0 back, 1 front


def component_index(block_row):
    """Flat positions of the 16 components of a block row, [row, bit]."""
    return OFFSET + block_row * ROW_BITS


# =============================================================================
# Encoder
# =============================================================================
def split_lanes(info):
    """Information bits [stream, bit] into lane rows [stream, lane, R, r, c]."""
    streams = info.shape[0]
    lanes = np.stack([info[:, 0::2], info[:, 1::2]], axis=1)
    return lanes.reshape(streams, 2, -1, B, INFO_COLUMNS)


def encode(lane_info):
    """Coded lane rows [..., R, r, 128] from information rows [..., R, r, 111]."""
    lead = lane_info.shape[:-3]
    rows = lane_info.shape[-3]
    info = lane_info.reshape(-1, rows, B, INFO_COLUMNS)
    array = np.zeros((info.shape[0], (SPAN + rows) * ROW_BITS), dtype=np.uint8)
    for block_row in range(rows):
        index = component_index(block_row)
        front = array[:, index[:, :N]]
        word = ebch.encode(np.concatenate([front, info[:, block_row]], axis=-1)[..., :ebch.INFO])
        array[:, index[:, N:]] = word[..., N:]
    coded = array.reshape(-1, SPAN + rows, B, N)[:, SPAN:]
    return coded.reshape(lead + (rows, B, N))


# =============================================================================
# Decoder
# =============================================================================
class Decoder:
    """Windowed decoder over whole lane streams.

    Schedule: stage t decodes the 16 components of block row R when block
    row R + 20*(t-1) arrives, stages in ascending order, every decode seeing
    all earlier writes. Stage 4 converts block row R to hard decisions
    (llr + both extrinsics, zero reads as 0) before it decodes row R.
    """

    def __init__(self, engine, scales=DEFAULT_SCALES, known_llr=None,
                 lags=tuple(STAGE_LAG * stage for stage in range(STAGES))):
        self.engine = engine
        self.scales = scales
        self.lags = lags
        if known_llr is None:
            known_llr = channel.LLR_MAX if engine.fixed else (engine.sum_max or 1e3)
        self.known_llr = known_llr
        self.soft_failures = 0
        self.soft_decodes = 0
        self.hard_failures = 0
        self.hard_decodes = 0

    def run(self, llr):
        """Decode lane LLRs [lane, R, r, 128]; returns hard bits of that shape."""
        lanes, rows = llr.shape[:2]
        dtype = np.int32 if self.engine.fixed else np.float64
        self.llr = np.full((lanes, SPAN + rows, B, N), self.known_llr, dtype=dtype)
        self.llr[:, SPAN:] = llr
        self.llr = self.llr.reshape(lanes, -1)
        self.extrinsic = np.zeros((lanes, self.llr.shape[1] * 2), dtype=dtype)
        self.hard = np.zeros((lanes, self.llr.shape[1]), dtype=np.uint8)
        self.rows = rows

        for arrival in range(rows + max(self.lags)):
            for stage in range(1, STAGES + 1):
                block_row = arrival - self.lags[stage - 1]
                if 0 <= block_row < rows:
                    if stage <= SOFT_STAGES:
                        self.soft_stage(stage, block_row)
                    else:
                        self.hard_stage(stage, block_row)

        return self.hard.reshape(lanes, SPAN + rows, B, N)[:, SPAN:]

    def soft_stage(self, stage, block_row):
        index = component_index(block_row)
        own = 2 * index + OWN_ROLE
        other = 2 * index + 1 - OWN_ROLE
        extrinsic, _, ok = siso.decode(self.llr[:, index], self.extrinsic[:, other],
                                       self.scales[stage - 1], self.engine)
        self.extrinsic[:, own] = extrinsic
        self.soft_decodes += ok.size
        self.soft_failures += int((~ok).sum())

    def hard_stage(self, stage, block_row):
        if stage == SOFT_STAGES + 1:
            positions = np.arange(ROW_BITS) + (SPAN + block_row) * ROW_BITS
            total = self.llr[:, positions] + self.extrinsic[:, 2 * positions] + \
                self.extrinsic[:, 2 * positions + 1]
            self.hard[:, positions] = total < 0

        index = component_index(block_row)
        ok, corrected = ebch.decode_hard(self.hard[:, index])
        self.hard[:, index] = corrected
        self.hard_decodes += ok.size
        self.hard_failures += int((~ok).sum())
