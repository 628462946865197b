# =============================================================================
# yf_model : reference model of the Yamba-FEC transmit direction
# =============================================================================

from .tx import (  # noqa: F401
    BEAT_W,
    DATA_POSITIONS,
    FAW_BITS,
    FRAME_BEATS,
    FRAME_HOST_BEATS,
    PILOT_MASK_BITS,
    BraidedEncoder,
    TxModel,
    host_from_line,
    lane_arrays_from_line,
    pilot_bits,
    scrambler_sequence,
)
from .hexio import read_host_file, read_line_file, bits_from_hex, hex_from_bits  # noqa: F401
