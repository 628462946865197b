#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : staircase decoder stimulus and expected tile rows
# =============================================================================
"""Write the stimulus and expected files that tb_yf_stc_dec reads.

stc_dec_stimulus.txt holds one record a line, in stream order:

  beat INDEX VALID LLR   one frame beat of the codeword stream: INDEX is
                         i_words_index (decimal), VALID is i_words_valid (hex)
                         and LLR is i_words_llr in hex, 1280 digits, most
                         significant first, so LLR b of slot s is bits
                         5*(128*s + b) + 4 .. +0
  flush                  a one-cycle flush pulse after an idle cycle
  idle N                 N cycles without a beat

stc_dec_expected.txt holds one line per tile row hand-over, in order:

  LOCK BEAT START END BLOCK ROW FIRST ROW_FAIL BLOCK_FAIL ONES ZEROS UNCORRECTABLE INFO

LOCK counts the locks from 0 and BEAT is the beat of the lock, from its
first beat, in which the window reads the tile row. START and END are the
beats of the lock that bring the codewords holding the first and the last
staircase bit of the tile row. BLOCK and ROW name the tile row. ROW_FAIL and INFO are hex, most significant first, the others
decimal. The decisions and flags come from the block-level model
yf_model.stc_dec_rx, the counts from the model's decisions and channel
signs, and the read beats from the schedule of dv/model/yf_stc_win_check.py.
"""

import argparse
import os
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(os.environ.get("YF_ROOT", pathlib.Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from yf_dec import channel  # noqa: E402
from yf_model import stc, stc_dec, stc_dec_rx  # noqa: E402
import yf_stc_win_check as schedule_check  # noqa: E402

CASES = ("clean", "awgn", "burst", "flush")
ESN0_DB = dict(awgn=13.9, burst=14.6, flush=14.0)
LLR_STEP = 0.5
LLR_W = 5
LLR_CLEAN = 12
HAM_WORDS = 8
TILE = 16
TILE_ROWS = 32
ROWS = stc.ROWS
COLUMNS = stc.COLUMNS
INFO_COLUMNS = stc.INFO_COLUMNS
BLOCKS_PER_FRAME = stc.BLOCKS_PER_FRAME
FRAME_BEATS = stc.FRAME_BEATS
INNER_WORDS = stc.INNER_WORDS
HAM_K = stc.HAM_K
HAM_N = stc.HAM_N
STAIRCASE_BITS = stc.STAIRCASE_BITS
BLOCK_BITS = stc.BLOCK_BITS
TAIL_BEATS = 600
BURST_BLOCK = 3
BURST_BEFORE = 520
BURST_AFTER = 140
FLUSH_PERIOD = 10
FLUSH_PHASE = 137
RELOCK_IDLE = 40
STIMULUS = "stc_dec_stimulus.txt"
EXPECTED = "stc_dec_expected.txt"


# =============================================================================
# Frame beats
# =============================================================================
def beat_words():
    """First codeword and count of codewords completed in each frame beat."""
    beats = schedule_check.codeword_beat(np.arange(INNER_WORDS))
    first = np.searchsorted(beats, np.arange(FRAME_BEATS), side="left")
    last = np.searchsorted(beats, np.arange(FRAME_BEATS), side="right")
    return first, last - first


def beat_line(index, count, llr):
    """A beat record: slots 0 upwards hold codewords index .. index + count - 1."""
    values = np.zeros((HAM_WORDS, HAM_N), dtype=np.int64)
    values[:count] = llr[index:index + count]
    fields = (values & ((1 << LLR_W) - 1)).reshape(-1)
    bits = ((fields[:, None] >> np.arange(LLR_W)) & 1).reshape(-1).astype(np.uint8)
    digits = np.packbits(bits[::-1]).tobytes().hex()
    return f"beat {index} {(1 << count) - 1:02x} {digits}\n"


# =============================================================================
# Channel
# =============================================================================
def frame_llrs(codewords, case, rng, frame):
    """Five-bit LLRs of one frame as the framer passes them on, pad known."""
    if case == "clean":
        llr = np.where(codewords == 1, -LLR_CLEAN, LLR_CLEAN).astype(np.int64)
    else:
        llr = stc_dec_rx.line_llrs(codewords, ESN0_DB[case], rng)
        llr = channel.quantise(llr, LLR_STEP).astype(np.int64)
    if case == "burst" and frame == 0:
        # wrong signs on the last row of block 2 and the start of block 3
        start = BURST_BLOCK * BLOCK_BITS - BURST_BEFORE
        for bit in range(start, start + BURST_BEFORE + BURST_AFTER):
            word, position = divmod(bit, HAM_K)
            sent = codewords[word, position]
            llr[word, position] = 2 if sent else -2
    return np.where(stc_dec_rx.PAD_MASK, stc_dec.LLR_MAX, llr)


# =============================================================================
# Expected tile rows
# =============================================================================
def parity_counts(decided, signs):
    """Corrected (ones, zeros) of the parity and pad bits of each block."""
    counted = np.zeros((INNER_WORDS, HAM_N), dtype=bool)
    counted[:, HAM_K:] = True
    counted |= stc_dec_rx.PAD_MASK
    ones = (decided == 1) & ~signs & counted
    zeros = (decided == 0) & signs & counted
    first_bit = np.minimum(np.arange(INNER_WORDS) * HAM_K, STAIRCASE_BITS - 1)
    block = first_bit // BLOCK_BITS
    return ([int(ones[block == b].sum()) for b in range(BLOCKS_PER_FRAME)],
            [int(zeros[block == b].sum()) for b in range(BLOCKS_PER_FRAME)])


class Lock:
    """One lock: frames sent from its first beat, decoded by the model."""

    def __init__(self, number, beats):
        self.number = number
        self.beats = beats
        self.window = stc_dec_rx.Window()
        self.blocks = []
        self.signs = []
        self.parity = []
        self.left = {}
        self.previous = np.zeros((ROWS, COLUMNS), dtype=np.uint8)
        self.rows = []

    def add_frame(self, llr):
        decided, _, _ = stc_dec.chase(llr, fixed=True)
        signs = llr < 0
        hard = decided[:, :HAM_K].reshape(-1)[:STAIRCASE_BITS].reshape(BLOCKS_PER_FRAME, ROWS, COLUMNS)
        sign = signs[:, :HAM_K].reshape(-1)[:STAIRCASE_BITS].reshape(BLOCKS_PER_FRAME, ROWS, COLUMNS)
        ones, zeros = parity_counts(decided, signs)
        for b in range(BLOCKS_PER_FRAME):
            self.blocks.append(hard[b])
            self.signs.append(sign[b])
            self.parity.append((ones[b], zeros[b]))

    def decode(self, last_block):
        """Push blocks 0 .. last_block into the model window."""
        for index in range(last_block + 1):
            leaving = index - stc_dec_rx.PAIRS
            rejected = self.window.rejected.get(leaving)
            out = self.window.push(self.blocks[index])
            if out is None:
                continue
            block_index, decided, flags = out
            column = self.window.rejected[block_index + 1][stc.ZERO_ROWS:stc.ZERO_ROWS + INFO_COLUMNS]
            final = stc_dec.is_codeword(stc_dec_rx.components(self.previous, decided))
            self.previous = decided.copy()

            # The window hands over the row flags and the block flag apart,
            # and together they must give the flags of the model.
            whole = bool(column.any()) or block_index == 0
            if whole != self.window.whole or not np.array_equal(flags, rejected | ~final | whole):
                sys.exit(f"gen_vectors: flags of block {block_index} differ from the model")
            self.left[block_index] = (decided.copy(), rejected | ~final, ~final, whole)

    def expected(self, egress):
        lines = []
        for (block, t), beat in sorted(egress.items(), key=lambda item: item[1]):
            if beat >= self.beats or block not in self.left:
                continue
            decided, row_flags, syndrome_fail, block_flag = self.left[block]
            rows = slice(TILE * t, TILE * t + TILE)
            hard = decided[rows]
            sign = self.signs[block][rows]
            ones = int(((hard == 1) & ~sign).sum())
            zeros = int(((hard == 0) & sign).sum())
            if t == TILE_ROWS - 1:
                ones += self.parity[block][0]
                zeros += self.parity[block][1]
            flags = sum(int(f) << i for i, f in enumerate(row_flags[rows]))
            info_bits = hard[:, :INFO_COLUMNS].reshape(-1)
            info = np.packbits(info_bits[::-1]).tobytes().hex()
            info = info[len(info) - (TILE * INFO_COLUMNS + 3) // 4:]
            first = int(block % BLOCKS_PER_FRAME == 0 and t == 0)
            frame, position = divmod(block, BLOCKS_PER_FRAME)
            start_bit = position * BLOCK_BITS + TILE * COLUMNS * t
            start = frame * FRAME_BEATS + schedule_check.codeword_beat(start_bit // HAM_K)
            end = frame * FRAME_BEATS + schedule_check.codeword_beat((start_bit + TILE * COLUMNS - 1) // HAM_K)
            lines.append(f"{self.number} {beat} {start} {end} {block} {t} {first} {flags:04x} {int(block_flag)} "
                         f"{ones} {zeros} {int(syndrome_fail[rows].sum())} {info}\n")
        return lines


def schedule_egress(blocks):
    """Read beat of every tile row of a lock, from the schedule checker."""
    lock = schedule_check.Lock(schedule_check.Schedule(), 0, 0, blocks, 1 << 40).build()
    return lock.egress


def period_start(block):
    return schedule_check.period_start(block, schedule_check.Schedule())


# =============================================================================
# Cases
# =============================================================================
def plan(case, frames):
    """Locks as (frames of data, beats sent)."""
    if case == "flush":
        cut = period_start(FLUSH_PERIOD) + FLUSH_PHASE
        first = -(-cut // FRAME_BEATS)
        return [(first, cut), (frames + 1, frames * FRAME_BEATS + TAIL_BEATS)]
    return [(frames + 1, frames * FRAME_BEATS + TAIL_BEATS)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=".")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=CASES, default="awgn")
    parser.add_argument("--frames", type=int, default=2, help="whole frames per lock")
    parser.add_argument("--relock-idle", type=int, default=RELOCK_IDLE,
                        help="cycles from the flush to the first beat of the next lock")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    encoder = stc.StaircaseEncoder()
    first_words, word_counts = beat_words()
    out = pathlib.Path(args.out)
    stimulus = open(out / STIMULUS, "w")
    expected = open(out / EXPECTED, "w")
    handovers = 0
    flagged = 0

    for number, (frames, beats) in enumerate(plan(args.case, args.frames)):
        if number > 0:
            stimulus.write("flush\n")
            stimulus.write(f"idle {args.relock_idle}\n")
        lock = Lock(number, beats)
        sent = 0
        for frame in range(frames):
            info = rng.integers(0, 2, (BLOCKS_PER_FRAME, ROWS, INFO_COLUMNS), dtype=np.uint8)
            blocks = np.array([encoder.encode_block(block) for block in info])
            codewords = stc_dec_rx.inner_encode(blocks)
            llr = frame_llrs(codewords, args.case, rng, frame if number == 0 else frame + 1)
            lock.add_frame(llr)
            for k in range(FRAME_BEATS):
                if sent == beats:
                    break
                stimulus.write(beat_line(first_words[k], word_counts[k], llr))
                sent += 1

        started = [b for b in range(len(lock.blocks)) if period_start(b) < beats]
        lock.decode(max(started))
        egress = schedule_egress(len(lock.blocks) + 1)
        lines = lock.expected(egress)
        expected.writelines(lines)
        handovers += len(lines)
        flagged += sum(1 for line in lines if line.split()[7] != "0000")

    stimulus.close()
    expected.close()
    print(f"gen_vectors: case {args.case}, {handovers} tile rows, {flagged} with row flags")
    return 0 if handovers else 1


if __name__ == "__main__":
    sys.exit(main())
