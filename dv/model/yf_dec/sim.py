# =============================================================================
# sim.py : one braided BER trial over DP-16QAM
# =============================================================================

import numpy as np

from . import braid, channel


# The zero history keeps the first block rows clean, and the error rate
# reaches its steady level only after about 100 block rows. The last block
# rows miss their partner components, which raises the errors of the last
# 50 or so. Both ends are left out of the count.
HEAD_ROWS = 120
TAIL_ROWS = 3 * braid.SPAN


def trial(esn0_db, engine, scales, streams, rows, seed, lags=None):
    """Encode, transmit and decode `streams` lane pairs of `rows` block rows.

    Returns counts of information bits, bit errors, bit errors of each lane
    and (lane, block row) pairs with errors, and the decoder.
    """
    rng = np.random.default_rng(seed)
    info = rng.integers(0, 2, size=(streams, 2 * rows * braid.B * braid.INFO_COLUMNS),
                        dtype=np.uint8)
    lanes = braid.split_lanes(info)
    coded = braid.encode(lanes)

    llr = channel.lane_llrs(coded, esn0_db, rng)
    if engine.fixed:
        llr = channel.quantise(llr, engine.step)

    decoder = braid.Decoder(engine, scales) if lags is None else \
        braid.Decoder(engine, scales, lags=lags)
    hard = decoder.run(llr.reshape((-1,) + llr.shape[2:]))
    hard = hard.reshape(coded.shape)

    counted = slice(HEAD_ROWS, rows - TAIL_ROWS)
    errors = hard[:, :, counted, :, :braid.INFO_COLUMNS] != lanes[:, :, counted]
    counts = dict(bits=errors.size, errors=int(errors.sum()),
                  lane_errors=errors.sum(axis=(0, 2, 3, 4)).tolist(),
                  rows_in_error=int(errors.any(axis=(3, 4)).sum()))
    return counts, decoder
