# =============================================================================
# stc_dec_rx.py : staircase receive model at block level
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from yf_dec import channel  # noqa: E402
from yf_model import stc, stc_dec  # noqa: E402

ROWS = stc.ROWS
COLUMNS = stc.COLUMNS
INFO_COLUMNS = stc.INFO_COLUMNS
ZERO_ROWS = stc.ZERO_ROWS
BLOCKS_PER_FRAME = stc.BLOCKS_PER_FRAME
PAD_BITS = stc.PAD_BITS
INNER_WORDS = stc.INNER_WORDS
FRAME_STAIRCASE_BITS = stc.STAIRCASE_BITS
WINDOW = 6
PAIRS = WINDOW - 1
LLR_STEP = 0.5
LLR_MAX = stc_dec.LLR_MAX

assert FRAME_STAIRCASE_BITS + PAD_BITS == INNER_WORDS * stc_dec.HAM_K


# =============================================================================
# Blocks and components
# =============================================================================
def components(previous, block):
    """Row components of a block, the first 512 bits from the previous block."""
    return np.concatenate([stc.front_part(previous), block], axis=1)


# =============================================================================
# Inner code and channel
# =============================================================================
def inner_encode(blocks):
    """Inner codewords of one frame from its eight blocks."""
    bits = np.concatenate([blocks.reshape(-1), np.zeros(PAD_BITS, dtype=np.uint8)])
    return stc.encode_inner(bits.reshape(INNER_WORDS, stc_dec.HAM_K))


def pad_mask():
    mask = np.zeros(INNER_WORDS * stc_dec.HAM_K, dtype=bool)
    mask[FRAME_STAIRCASE_BITS:] = True
    full = np.zeros((INNER_WORDS, stc_dec.HAM_N), dtype=bool)
    full[:, :stc_dec.HAM_K] = mask.reshape(INNER_WORDS, stc_dec.HAM_K)
    return full


PAD_MASK = pad_mask()


def line_llrs(codewords, esn0_db, rng):
    """Exact LLRs of inner codewords sent over DP-16QAM.

    FEC data bit f is data bit 128 + f, so even bits of a codeword take the
    sign and odd bits the amplitude of one dimension.
    """
    received = channel.transmit(codewords[:, 0::2], codewords[:, 1::2], esn0_db, rng)
    sign, amplitude = channel.llr(received, esn0_db)
    llr = np.empty(codewords.shape)
    llr[:, 0::2] = sign
    llr[:, 1::2] = amplitude
    return llr


def inner_decode(llr, fixed=True):
    """Chase decode of a frame, pad bits known. Returns (blocks, inner fails)."""
    if fixed:
        llr = np.where(PAD_MASK, LLR_MAX, llr)
    else:
        llr = np.where(PAD_MASK, LLR_MAX * LLR_STEP, llr)
    word, fail, _ = stc_dec.chase(llr, fixed=fixed)
    bits = word[:, :stc_dec.HAM_K].reshape(-1)[:FRAME_STAIRCASE_BITS]
    return bits.reshape(BLOCKS_PER_FRAME, ROWS, COLUMNS), int(fail.sum())


# =============================================================================
# Staircase window
# =============================================================================
class Window:
    """Six blocks. Every new block decodes the five pairs oldest first.

    Pair j holds the row components of block j, whose first 512 bits are the
    columns of block j-1.
    """

    def __init__(self):
        self.blocks = {-1: np.zeros((ROWS, COLUMNS), dtype=np.uint8)}
        self.rejected = {}
        self.newest = -1
        self.decodes = 0
        self.failures = 0
        self.whole = False
        self.leaving = None

    def decode_pair(self, index):
        previous = self.blocks[index - 1]
        block = self.blocks[index]
        received = components(previous, block)
        word, mask, fail, _ = stc_dec.decode(received)

        # A correction of a bit known to be zero (the two zero rows, or the
        # history block before pair 0) proves a miscorrection, so the
        # component is rejected and keeps its word.
        known = np.zeros(received.shape, dtype=bool)
        known[:ZERO_ROWS, :ROWS] = True
        if index == 0:
            known[:, :ROWS] = True
        miscorrected = (mask.astype(bool) & known).any(axis=1)
        word[miscorrected] = received[miscorrected]
        fail = fail | miscorrected

        self.blocks[index] = word[:, ROWS:]
        if index > 0:
            previous[:, :] = word[ZERO_ROWS:, :ROWS].T
        self.rejected[index] = fail
        self.decodes += ROWS
        self.failures += int(fail.sum())

    def push(self, block):
        """Add the next block and decode. Returns (index, block, flags) of
        the block that leaves, or None."""
        self.newest += 1
        self.blocks[self.newest] = block.copy()
        for index in range(max(0, self.newest - PAIRS + 1), self.newest + 1):
            self.decode_pair(index)

        leaving = self.newest - PAIRS
        if leaving < 0:
            return None
        left = self.blocks.pop(leaving - 1)
        block = self.blocks[leaving]
        final = stc_dec.is_codeword(components(left, block))
        rows = self.rejected.pop(leaving)
        flags = rows | ~final

        # A failed column component holding information bits of the block
        # flags the block whole, whatever its row components, because a row
        # component decoded into another codeword passes its checks while the
        # column components across its wrong bits fail. Block 0 of a lock is
        # flagged whole because the transmitter need not have restarted.
        column = self.rejected[leaving + 1][ZERO_ROWS:ZERO_ROWS + INFO_COLUMNS]
        self.whole = bool(column.any()) or leaving == 0
        if self.whole:
            flags = np.ones(ROWS, dtype=bool)
        self.leaving = dict(rows=rows, final=final, columns=np.flatnonzero(column))
        return leaving, block, flags


# =============================================================================
# Trial
# =============================================================================
def missed_rows(seed, index, error_rows, flags, window, wrong):
    """Rows in error that the rule leaves unflagged, with what failed."""
    cases = []
    state = window.leaving
    failed_columns = set((state["columns"] + ZERO_ROWS).tolist())
    for row in np.flatnonzero(error_rows & ~flags):
        columns = np.flatnonzero(wrong[row]).tolist()
        cases.append(dict(
            seed=seed, block=int(index), row=int(row), wrong_columns=columns,
            failed_column_components=[c + ZERO_ROWS for c in columns
                                      if c + ZERO_ROWS in failed_columns],
            failed_rows=int(state["rows"].sum()), failed_final=int((~state["final"]).sum()),
            failed_columns=len(failed_columns)))
    return cases


def trial_frames(esn0_db, frames, seed, fixed=True):
    """Information, blocks, inner codewords and LLRs of each frame of a trial."""
    rng = np.random.default_rng(seed)
    encoder = stc.StaircaseEncoder()
    for _ in range(frames):
        info = rng.integers(0, 2, (BLOCKS_PER_FRAME, ROWS, INFO_COLUMNS), dtype=np.uint8)
        blocks = np.array([encoder.encode_block(block_info) for block_info in info])
        codewords = inner_encode(blocks)
        llr = line_llrs(codewords, esn0_db, rng)
        if fixed:
            llr = channel.quantise(llr, LLR_STEP)
        yield info, blocks, codewords, llr


def trial(esn0_db, frames, seed, fixed=True, head_blocks=WINDOW, watch=()):
    """Send `frames` frames and count errors in the information bits of the
    blocks that leave the window, leaving out the first head_blocks.

    watch holds (block, row) pairs whose state is recorded in counts["watched"]."""
    window = Window()
    sent = {}
    counts = dict(bits=0, errors=0, pre_errors=0, pre_bits=0, inner_errors=0, inner_bits=0, inner_fails=0,
                  inner_words=0,
                  blocks=0, rows_in_error=0, flagged=0, unflagged_error_rows=0, whole_blocks=0,
                  decodes=0, rejects=0, missed=[], watched=[])

    for info, blocks, codewords, llr in trial_frames(esn0_db, frames, seed, fixed):
        counts["pre_errors"] += int(((llr < 0) != codewords.astype(bool)).sum())
        counts["pre_bits"] += codewords.size
        hard, inner_fails = inner_decode(llr, fixed)
        counts["inner_errors"] += int((hard != blocks).sum())
        counts["inner_bits"] += hard.size
        counts["inner_fails"] += inner_fails
        counts["inner_words"] += INNER_WORDS

        for block, received in zip(blocks, hard):
            sent[window.newest + 1] = block
            out = window.push(received)
            if out is None:
                continue
            index, decoded, flags = out
            reference = sent.pop(index)
            if index < head_blocks:
                continue
            wrong = decoded[:, :INFO_COLUMNS] != reference[:, :INFO_COLUMNS]
            error_rows = wrong.any(axis=1)
            counts["bits"] += wrong.size
            counts["errors"] += int(wrong.sum())
            counts["blocks"] += 1
            counts["rows_in_error"] += int(error_rows.sum())
            counts["flagged"] += int(flags.sum())
            counts["unflagged_error_rows"] += int((error_rows & ~flags).sum())
            counts["whole_blocks"] += int(window.whole)
            counts["missed"] += missed_rows(seed, index, error_rows, flags, window, wrong)
            for block_index, row in watch:
                if block_index == index:
                    counts["watched"].append(dict(
                        block=int(index), row=int(row), in_error=bool(error_rows[row]),
                        flagged=bool(flags[row]), whole=window.whole,
                        row_flag=bool(window.leaving["rows"][row] or not window.leaving["final"][row]),
                        failed_rows=int(window.leaving["rows"].sum()),
                        failed_columns=len(window.leaving["columns"]),
                        wrong_columns=np.flatnonzero(wrong[row]).tolist()))
    counts["decodes"] = window.decodes
    counts["rejects"] = window.failures
    return counts
