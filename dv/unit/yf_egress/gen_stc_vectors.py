#!/usr/bin/env python3
# =============================================================================
# gen_stc_vectors.py : staircase egress tile rows and host beats
# =============================================================================
"""Write the tile row stream that tb_yf_egress_stc drives and the host beats
that it must deliver.

tiles.txt holds one record a line, ``op gap arg first block_fail row_fail
info``. ``op`` is T for a tile row, F for a flush, S for a stop of ``arg``
cycles and G for ``arg`` cycles without a frame beat, each after ``gap`` idle
cycles. Idle cycles and tile rows are frame beats, the other cycles are not.
expected.txt holds ``fail data position beat`` of every host beat in delivery
order, where a host beat whose latency is checked has its position in the
frame and the frame beat of the tile row that completes it, and any other has
-1 in both. Both sides come from the model's scrambler and the host beat and
flag rules of the interface specification.

With --frames the stream is instead one lock of whole frames whose tile rows
are handed over in the frame beats of the staircase window schedule, with
random line gaps between the beats.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from yf_model import hexio, stc  # noqa: E402
import yf_stc_win_check as window  # noqa: E402

BEAT_W = stc.BEAT_W
TILE = 16
TILE_ROWS = stc.ROWS // TILE
TILE_INFO_W = TILE * stc.INFO_COLUMNS
FRAME_ROWS = stc.BLOCKS_PER_FRAME * stc.ROWS
FRAME_TILE_ROWS = stc.BLOCKS_PER_FRAME * TILE_ROWS

# egress holds three tile rows and sends one host beat a cycle, the first two
# cycles after its tile row arrives
EGRESS_ROWS = 3
BEATS_PER_TILE_MIN = TILE_INFO_W // BEAT_W
PENDING_MAX = (EGRESS_ROWS - 1) * BEATS_PER_TILE_MIN
SEND_DELAY = 2

FLUSH_DRAIN = 16
START_GUARD = 8


# =============================================================================
# Frames
# =============================================================================
class Frame:
    """Host bits, scrambled information bits and block row flags of one frame."""

    def __init__(self, rng, row_rate, block_rate):
        self.host = rng.integers(0, 2, stc.FRAME_INFO_BITS, dtype=np.uint8)
        self.info = self.host ^ stc.scrambler_sequence(stc.FRAME_INFO_BITS)
        self.row_fail = rng.random(FRAME_ROWS) < row_rate
        self.block_fail = rng.random(stc.BLOCKS_PER_FRAME) < block_rate

    def tile(self, number):
        block, tile_row = divmod(number, TILE_ROWS)
        start = number * TILE_INFO_W
        rows = self.row_fail[block * stc.ROWS + TILE * tile_row:][:TILE]
        return self.info[start:start + TILE_INFO_W], rows, bool(self.block_fail[block])

    def beat(self, number):
        """Host bits and flag of host beat `number`: any bit in a flagged row."""
        bits = np.arange(number * BEAT_W, (number + 1) * BEAT_W)
        block = bits // stc.BLOCK_INFO_BITS
        row = block * stc.ROWS + (bits % stc.BLOCK_INFO_BITS) // stc.INFO_COLUMNS
        fail = bool(self.row_fail[row].any() or self.block_fail[block].any())
        return self.host[bits], fail


# =============================================================================
# Stream
# =============================================================================
class Stream:
    """Tile row records and the host beats that the interface rules deliver."""

    def __init__(self, rng, args):
        self.rng = rng
        self.args = args
        self.records = []
        self.expected = []
        self.cycle = 0
        self.pending = []
        self.frame = None
        self.next_tile = 0
        self.delivered_bits = 0
        self.beats_out = 0
        self.frame_beat = 0
        self.timed = False

    def _pending_beats(self, cycle):
        """Host beats still held in `cycle`, one sent a cycle from SEND_DELAY after arrival."""
        self.pending = [(start, end) for start, end in self.pending if end > cycle]
        return sum(end - max(cycle, start) for start, end in self.pending)

    def _arrive(self, beats):
        arrival = self.cycle - 1
        start = max([arrival + SEND_DELAY] + [end for _, end in self.pending])
        self.pending.append((start, start + beats))

    def _wait(self, gap, limit):
        while self._pending_beats(self.cycle + gap) > limit:
            gap += 1
        return gap

    def _record(self, op, gap, arg=0, first=0, block_fail=0, row_fail=0, info="0"):
        self.records.append("%s %d %d %d %d %04x %s" % (op, gap, arg, first, block_fail, row_fail, info))
        self.cycle += gap + 1
        self.frame_beat += gap + int(op == "T")

    def _gap(self):
        burst = self.rng.random() < self.args.burst_rate
        gap = 0 if burst else int(self.rng.integers(self.args.gap_min, self.args.gap_max + 1))
        return self._wait(gap, PENDING_MAX)

    def _emit_complete(self):
        while (self.beats_out + 1) * BEAT_W <= self.delivered_bits:
            bits, fail = self.frame.beat(self.beats_out)
            position, beat = (self.beats_out, self.frame_beat - 1) if self.timed else (-1, -1)
            self.expected.append("%d %s %d %d" % (fail, hexio.hex_from_bits(bits)[0], position, beat))
            self.beats_out += 1

    def start_lock(self):
        self.frame = Frame(self.rng, self.args.row_rate, self.args.block_rate)
        self.next_tile = 0
        self.delivered_bits = 0
        self.beats_out = 0

    def tile(self, gap=None, taken=True, paced=False):
        """The next tile row of the lock, taken by the egress or discarded."""
        if self.next_tile == FRAME_TILE_ROWS:
            self.frame = Frame(self.rng, self.args.row_rate, self.args.block_rate)
            self.next_tile = 0
            self.delivered_bits = 0
            self.beats_out = 0
        if not paced:
            gap = self._gap() if gap is None else self._wait(gap, PENDING_MAX)
        info, rows, block_fail = self.frame.tile(self.next_tile)
        row_word = int(sum(1 << i for i in range(TILE) if rows[i]))
        self._record("T", gap, 0, int(self.next_tile == 0), int(block_fail), row_word,
                     hexio.hex_from_bits(info)[0])
        self.next_tile += 1
        if taken:
            self._arrive(self.beats_of_last())
            self.delivered_bits += TILE_INFO_W
            self._emit_complete()

    def beats_of_last(self):
        before = (self.delivered_bits // BEAT_W)
        return (self.delivered_bits + TILE_INFO_W) // BEAT_W - before

    def stray(self, gap, first):
        """A tile row that the egress must discard."""
        frame = Frame(self.rng, 0.5, 0.5)
        info, rows, block_fail = frame.tile(0)
        row_word = int(sum(1 << i for i in range(TILE) if rows[i]))
        self._record("T", gap, 0, int(first), int(block_fail), row_word, hexio.hex_from_bits(info)[0])

    def flush(self, gap):
        """A flush with at most one tile row of host beats waiting, so that the
        late tile rows that follow are not held back past the drain."""
        self._record("F", self._wait(gap, PENDING_MAX - BEATS_PER_TILE_MIN - 1))
        return self.cycle - 1

    def stop(self, gap, cycles):
        self._record("S", gap, cycles)
        self.cycle += cycles
        self.pending = []

    def tiles(self, count):
        for _ in range(count):
            self.tile()

    def line_gap(self, gap, cycles):
        self._record("G", gap, cycles)
        self.cycle += cycles - 1


# =============================================================================
# Scenario
# =============================================================================
def build(args):
    rng = np.random.default_rng(args.seed)
    stream = Stream(rng, args)

    # lock A: a whole frame, then a flush in the middle of a block of the next,
    # with late tile rows of the old lock inside the drain
    stream.start_lock()
    stream.tile(gap=START_GUARD + 4)
    stream.tiles(FRAME_TILE_ROWS + int(rng.integers(2, 4)) * TILE_ROWS + int(rng.integers(3, 29)))
    flush_cycle = stream.flush(int(rng.integers(0, 6)))
    for _ in range(int(rng.integers(1, 3))):
        stream.tile(gap=int(rng.integers(0, 4)))
    if stream.cycle - 1 > flush_cycle + FLUSH_DRAIN:
        raise RuntimeError("late tile row after the drain of the flush")

    # a tile row of the old lock after the drain, which waits for a first one
    stream.stray(FLUSH_DRAIN + 20, 0)

    # lock B: more than a frame, then a stop with a host beat under assembly
    stream.start_lock()
    stream.tile(gap=40)
    stream.tiles(FRAME_TILE_ROWS + TILE_ROWS + int(rng.integers(1, 30)))
    stream.stop(300, int(rng.integers(1, 4)))

    # right after the start, and later without a first tile row
    stream.stray(int(rng.integers(0, START_GUARD - 1)), 1)
    stream.stray(START_GUARD + 10, 0)

    # lock C: two blocks and a half
    stream.start_lock()
    stream.tile(gap=30)
    stream.tiles(2 * TILE_ROWS + int(rng.integers(1, 31)))
    return stream


def build_frames(args):
    """One lock of whole frames, each tile row handed over in the frame beat of
    its egress read in the window schedule, which keeps the egress within its
    three tile rows at one host beat per frame beat. A line gap of one cycle or
    more follows a frame beat with probability --gap-pct, and each further
    cycle of it with the same probability."""
    rng = np.random.default_rng(args.seed)
    stream = Stream(rng, args)
    # The lock runs a frame longer, because the last blocks of a lock are read
    # out earlier, with no decodes after them.
    blocks = args.frames * stc.BLOCKS_PER_FRAME
    lock = window.Lock(window.Schedule(), 0, 0, blocks + stc.BLOCKS_PER_FRAME + 1, 1 << 40).build()
    beats = sorted(beat for (block, _), beat in lock.egress.items() if block < blocks)
    lead = beats[0] - START_GUARD - 4
    tile_beats = set(beat - lead for beat in beats)
    last = max(tile_beats)
    gap_rate = args.gap_pct / 100.0

    stream.start_lock()
    stream.timed = True
    idle = 0
    for beat in range(last + 1):
        if beat in tile_beats:
            stream.tile(gap=idle, paced=True)
            idle = 0
        else:
            idle += 1
        cycles = 0
        while rng.random() < gap_rate:
            cycles += 1
        if cycles:
            stream.line_gap(idle, cycles)
            idle = 0
    return stream


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=".")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--row-rate", type=float, default=0.03)
    parser.add_argument("--block-rate", type=float, default=0.15)
    parser.add_argument("--gap-min", type=int, default=6)
    parser.add_argument("--gap-max", type=int, default=16)
    parser.add_argument("--burst-rate", type=float, default=0.25)
    parser.add_argument("--frames", type=int, default=0)
    parser.add_argument("--gap-pct", type=float, default=0.0)
    args = parser.parse_args()

    stream = build_frames(args) if args.frames else build(args)
    out = pathlib.Path(args.out)
    (out / "tiles.txt").write_text("\n".join(stream.records) + "\n")
    (out / "expected.txt").write_text("\n".join(stream.expected) + "\n")
    flagged = sum(line.startswith("1") for line in stream.expected)
    print("%d records, %d host beats expected, %d flagged, %d cycles of stimulus"
          % (len(stream.records), len(stream.expected), flagged, stream.cycle))


if __name__ == "__main__":
    main()
