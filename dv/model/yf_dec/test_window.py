# =============================================================================
# test_window.py : checks of the exact-schedule braided decoder
# =============================================================================

import math
import unittest

import numpy as np

from . import braid, channel, siso, window

FRAME_BEATS = 1190
FRAME_ROWS = 288


def completion(frame_row):
    return math.ceil((2048 * (frame_row + 1) - 80) / 496)


def start(slot):
    return 1190 * (slot // FRAME_ROWS) + completion(slot % FRAME_ROWS) + 1


def stream(rng, frames):
    """Lane information and codewords of whole frames from zero history."""
    info = rng.integers(0, 2, (2, frames * FRAME_ROWS, 16, 111), dtype=np.uint8)
    return info, braid.encode(info)


def clean_llr(rng, coded):
    """Sign-correct LLRs of random size 1 to 15."""
    size = rng.integers(1, 16, coded.shape)
    return np.where(coded == 0, size, -size).astype(np.int32)


def events_of(llr, beats):
    lane_beats = window.frame_beats(llr.reshape(2, -1))
    return [("beat", int(index % FRAME_BEATS == 0), lane_beats[index]) for index in range(beats)]


def beats_for(frames):
    """Beats up to the hand-over of the last row of `frames` frames."""
    return start(frames * FRAME_ROWS - 1 + 104) + 3 + 1


# =============================================================================
# Error-free and codeword streams
# =============================================================================
class CleanStreamTest(unittest.TestCase):

    @classmethod
    def setUpClass(cls):
        rng = np.random.default_rng(11)
        cls.info, cls.coded = stream(rng, 3)
        cls.llr = clean_llr(rng, cls.coded)
        cls.scales = tuple(int(value) for value in rng.integers(0, 32, 3))
        cls.window = window.Window(siso.Engine(), cls.scales)
        cls.handovers = cls.window.run(events_of(cls.llr, beats_for(2)))
        cls.core = cls.window.cores[0]

    def test_every_row_leaves_in_order(self):
        self.assertEqual([h.row for h in self.handovers], list(range(2 * FRAME_ROWS)))
        self.assertEqual([h.row for h in self.handovers if h.first], [0, FRAME_ROWS])

    def test_information_returned(self):
        for handover in self.handovers:
            expected = self.info[:, handover.row].reshape(2, -1)
            self.assertTrue(np.array_equal(handover.info, expected), handover.row)

    def test_only_history_rows_flagged(self):
        self.assertEqual([h.row for h in self.handovers if h.fail], list(range(21)))
        for handover in self.handovers:
            self.assertEqual((handover.ones, handover.zeros, handover.uncorrectable), (0, 0, 0))

    def test_hand_over_beats(self):
        # egress read in beat 3 of slot R + 104, 433 to 435 beats after row R completes
        for handover in self.handovers:
            self.assertEqual(handover.beat, start(handover.row + 104) + 3)
            done = 1190 * (handover.row // FRAME_ROWS) + completion(handover.row % FRAME_ROWS)
            self.assertIn(handover.beat - done, (433, 434, 435))

    def test_codeword_unchanged_by_every_stage(self):
        core = self.core
        stats = core.stats
        self.assertEqual(stats["soft_failures"] + stats["hard_failures"], 0)
        self.assertGreater(stats["soft_decodes"], 0)

        # extrinsics agree with the codeword or are zero, on every written row
        rows = 2 * FRAME_ROWS
        sign = 1 - 2 * self.coded[:, :rows].reshape(2, -1).astype(np.int32)
        used = slice(window.SPAN * window.ROW_BITS, (window.SPAN + rows) * window.ROW_BITS)
        for array in (core.back, core.front):
            self.assertTrue((array[:, used].astype(np.int32) * sign >= 0).all())
        self.assertTrue((core.back[:, used] != 0).any())

        # hard and final words equal the codeword
        self.assertTrue(np.array_equal(core.hard[:, used], self.coded[:, :rows].reshape(2, -1)))
        self.assertTrue(np.array_equal(core.final[:, used], self.coded[:, :rows].reshape(2, -1)))


class CodewordStreamTest(unittest.TestCase):

    def test_full_size_llrs_pass(self):
        rng = np.random.default_rng(5)
        info, coded = stream(rng, 2)
        llr = np.where(coded == 0, 15, -15)
        handovers = window.Window(siso.Engine()).run(events_of(llr, FRAME_BEATS + 700))
        self.assertGreater(len(handovers), 200)
        for handover in handovers:
            self.assertTrue(np.array_equal(handover.info, info[:, handover.row].reshape(2, -1)))
            self.assertEqual(handover.fail, handover.row < 21)

    def test_minus_16_reads_as_minus_15(self):
        rng = np.random.default_rng(6)
        _, coded = stream(rng, 2)
        llr = channel.quantise(rng.normal(0, 6, coded.shape) * (1 - 2.0 * coded), 1.0)
        wide = np.where(llr == -15, -16, llr)
        beats = FRAME_BEATS + 500
        first = window.Window(siso.Engine()).run(events_of(llr, beats))
        second = window.Window(siso.Engine()).run(events_of(wide, beats))
        self.assertEqual(len(first), len(second))
        for one, other in zip(first, second):
            self.assertEqual((one.beat, one.fail, one.ones, one.zeros, one.uncorrectable),
                             (other.beat, other.fail, other.ones, other.zeros, other.uncorrectable))
            self.assertTrue(np.array_equal(one.info, other.info))

    def test_float_variant_clean(self):
        rng = np.random.default_rng(7)
        info, coded = stream(rng, 2)
        llr = np.where(coded == 0, 1.0, -1.0) * rng.uniform(0.2, 7.0, coded.shape)
        engine = siso.Engine().floating()
        handovers = window.Window(engine).run(events_of(llr, FRAME_BEATS + 500))
        self.assertGreater(len(handovers), 100)
        for handover in handovers:
            self.assertTrue(np.array_equal(handover.info, info[:, handover.row].reshape(2, -1)))
            self.assertEqual(handover.fail, handover.row < 21)


# =============================================================================
# Visibility of section 6.3
# =============================================================================
def expected_writer(read):
    """(stage, slot) of the last write that the read must see, by the table of 6.3."""
    s, t, column, row = read.slot, read.stage, read.column, read.block_row
    if row < 0:
        return (-1, -1)
    if read.array == "FE" and read.role == "back":
        x = s - 20 * (t - 1)
        seen = t - 1 if column >= 3 else t - 2
        return (seen, x + 21 - 2 * column + 20 * (seen - 1)) if seen >= 1 else (-1, -1)
    if read.array == "BE" and read.role == "front":
        return (t, row + 20 * (t - 1))
    if read.role == "convert":
        if read.array == "BE":
            return (3, row + 40)
        seen = 3 if column >= 3 else 2
        return (seen, row + 21 - 2 * column + 20 * (seen - 1))
    if read.array == "HD" and t == 4:
        return (4, row + 60)
    if read.array == "HD" and read.role == "back":
        return (4, row + 60) if column <= 1 else (4, row + 81 - 2 * column)
    if read.array == "HD" and read.role == "front":
        x = s - 80
        return (4, x + 60) if column == 0 else (5, row + 80)
    if read.array == "FIN":
        return (5, row + 101 - 2 * column)
    raise AssertionError(f"unexpected read {read}")


class VisibilityTest(unittest.TestCase):

    @classmethod
    def setUpClass(cls):
        rng = np.random.default_rng(3)
        _, coded = stream(rng, 2)
        received = channel.transmit(coded[0], coded[1], 13.5, rng)
        llr = np.stack([channel.quantise(value, 0.5) for value in channel.llr(received, 13.5)])
        cls.window = window.Window(siso.Engine(), trace=True)
        cls.window.run(events_of(llr, FRAME_BEATS + 400))
        cls.reads = cls.window.cores[0].trace

    def test_every_read_sees_the_slot_rule(self):
        wrong = [read for read in self.reads
                 if (read.writer_stage, read.writer_slot) != expected_writer(read)]
        self.assertEqual(wrong[:5], [])
        self.assertGreater(len(self.reads), 20000)

    def test_substituted_reads_have_no_visible_write(self):
        substituted = [read for read in self.reads if read.substituted]
        self.assertGreater(len(substituted), 1000)
        self.assertTrue(all(read.writer_stage < 0 for read in substituted))

    def test_cases_of_the_table_occur(self):
        def count(condition):
            return sum(1 for read in self.reads if read.block_row >= 0 and condition(read))

        cases = {
            "FE C=1, stage 3 back sees stage 1":
                lambda r: r.array == "FE" and r.role == "back" and r.stage == 3 and
                r.column == 1 and r.writer_stage == 1,
            "FE C=2, stage 3 back sees stage 1":
                lambda r: r.array == "FE" and r.role == "back" and r.stage == 3 and
                r.column == 2 and r.writer_stage == 1,
            "FE C=1, stage 2 back sees zero":
                lambda r: r.array == "FE" and r.role == "back" and r.stage == 2 and
                r.column == 1 and r.substituted,
            "FE C=1 and 2, conversion sees stage 2":
                lambda r: r.role == "convert" and r.array == "FE" and r.column in (1, 2) and
                r.writer_stage == 2,
            "BE C=0, stage 2 front sees stage 2 one slot before stage 3":
                lambda r: r.array == "BE" and r.role == "front" and r.stage == 2 and
                r.column == 0 and r.writer_stage == 2,
            "HD C=1, stage 5 back without stage 4 front fixes":
                lambda r: r.array == "HD" and r.stage == 5 and r.role == "back" and
                r.column == 1 and r.writer_slot == r.block_row + 60,
            "HD C=0, stage 4 front without stage 5 back fixes":
                lambda r: r.array == "HD" and r.stage == 4 and r.column == 0 and
                r.writer_slot == r.slot - 21,
            "FE C>=3, next stage sees the result":
                lambda r: r.array == "FE" and r.role == "back" and r.column >= 3 and
                r.writer_stage == r.stage - 1,
            "HD C>=2, stage 5 back sees stage 4 front":
                lambda r: r.array == "HD" and r.stage == 5 and r.role == "back" and
                r.column >= 2 and r.writer_slot == r.block_row + 81 - 2 * r.column,
        }
        for name, condition in cases.items():
            self.assertGreater(count(condition), 100, name)

    def test_stage_3_writes_no_front_extrinsic_below_column_3(self):
        writer = self.window.cores[0].writer["FE"]
        self.assertFalse((writer[:, :3, 0] == 3).any())
        self.assertTrue((writer[:, 3:, 0] == 3).any())


# =============================================================================
# Masked hard writes of section 7
# =============================================================================
def position(row, block_column, row_in_block, column_in_block):
    return (window.SPAN + row) * window.ROW_BITS + row_in_block * 128 + \
        16 * block_column + column_in_block


class MaskedWriteTest(unittest.TestCase):
    """Errors placed in HD between slots so that one writer fails and the other fixes."""

    def setUp(self):
        rng = np.random.default_rng(4)
        _, coded = stream(rng, 1)
        self.core = window.Core(siso.Engine(), window.DEFAULT_SCALES, 2, 160)
        llr = np.where(coded[:, :160] == 0, 15, -15)
        self.core.llr[:, window.SPAN * window.ROW_BITS:] = llr.reshape(2, -1)

    def run_to(self, slot):
        while self.core.next_slot < slot:
            self.core.slot(self.core.next_slot)

    def flip(self, bits):
        for bit in bits:
            self.core.hard[0, bit] ^= 1

    def test_failed_stage_4_front_keeps_the_stage_5_back_fix(self):
        # block (30, 0): stage 5 back of row 30 in slot 110 fixes the bit, stage 4
        # front of row 51 in slot 111 reads it before that fix and fails
        fixed = position(30, 0, 3, 5)
        self.run_to(110)
        original = self.core.hard[0, fixed]
        self.flip([fixed, position(32, 1, 7, 5), position(34, 2, 9, 5)])
        failures = self.core.stats["hard_failures"]
        self.run_to(114)
        self.assertEqual(self.core.stats["hard_failures"], failures + 1)
        self.assertEqual(self.core.hard[0, fixed], original)

    def test_failed_stage_5_back_keeps_the_stage_4_front_fix(self):
        # block (40, 1): stage 4 front of row 59 in slot 119 fixes the bit, stage 5
        # back of row 40 in slot 120 reads it before that fix and fails
        fixed = position(40, 1, 2, 6)
        self.run_to(119)
        original = self.core.hard[0, fixed]
        self.flip([fixed, position(40, 4, 2, 3), position(40, 6, 2, 9)])
        failures = self.core.stats["hard_failures"]
        self.run_to(123)
        self.assertEqual(self.core.stats["hard_failures"], failures + 1)
        self.assertEqual(self.core.hard[0, fixed], original)


# =============================================================================
# Flush and relock
# =============================================================================
class FlushTest(unittest.TestCase):

    def test_flush_cancels_and_relock_restarts(self):
        rng = np.random.default_rng(9)
        info, coded = stream(rng, 3)
        llr = clean_llr(rng, coded)
        cut = FRAME_BEATS + 377
        before = events_of(llr, cut)
        after = events_of(llr, beats_for(1) + 40)
        handovers = window.Window(siso.Engine()).run(before + [("flush",)] + after)

        # the old lock stops at the flush, the new one starts from row 0
        old = [h for h in handovers if h.beat < cut]
        new = [h for h in handovers if h.beat >= cut]
        self.assertEqual([h.row for h in old], [r for r in range(600) if start(r + 104) + 3 < cut])
        self.assertEqual(new[0].row, 0)
        self.assertEqual(new[0].beat, cut + start(104) + 3)
        self.assertEqual([h.row for h in new], list(range(len(new))))
        self.assertGreaterEqual(len(new), FRAME_ROWS)
        for handover in new:
            self.assertTrue(np.array_equal(handover.info, info[:, handover.row].reshape(2, -1)))
            self.assertEqual(handover.fail, handover.row < 21)


# =============================================================================
# Noisy stream
# =============================================================================
class NoisyStreamTest(unittest.TestCase):

    def test_14_db_corrects_every_row(self):
        rng = np.random.default_rng(21)
        info, coded = stream(rng, 2)
        received = channel.transmit(coded[0], coded[1], 14.0, rng)
        llr = np.stack([channel.quantise(value, 0.5) for value in channel.llr(received, 14.0)])
        self.assertGreater(int(((llr < 0) != coded.astype(bool)).sum()), 10000)
        handovers = window.Window(siso.Engine()).run(events_of(llr, FRAME_BEATS + 700))
        for handover in handovers:
            self.assertTrue(np.array_equal(handover.info, info[:, handover.row].reshape(2, -1)))
            self.assertEqual(handover.fail, handover.row < 21)
        self.assertGreater(sum(h.ones + h.zeros for h in handovers), 10000)


class OrderedDecoder(braid.Decoder):
    """Ordered model with hard writes to history rows dropped, as section 8 asks."""

    def hard_stage(self, stage, block_row):
        super().hard_stage(stage, block_row)
        self.hard[:, :braid.SPAN * braid.ROW_BITS] = 0


class OrderedModelTest(unittest.TestCase):

    def test_one_slot_visibility_gives_the_ordered_model(self):
        # every write seen from the next slot and stage 3 writing every FE column
        # is the schedule of braid.Decoder, so the two must agree bit for bit
        for engine in (siso.Engine(), siso.Engine().floating()):
            rng = np.random.default_rng(8)
            _, coded = stream(rng, 2)
            coded = coded[:, :300]
            received = channel.transmit(coded[0], coded[1], 13.4, rng)
            llr = np.stack(channel.llr(received, 13.4))
            if engine.fixed:
                llr = channel.quantise(llr, 0.5)
            final, _ = window.decode_lanes(llr, engine, soft_visible=1, hard_visible=1,
                                           stage3_front_first=0)
            ordered = OrderedDecoder(engine, known_llr=window.history_llr(engine)).run(llr)
            exact, _ = window.decode_lanes(llr, engine)
            complete = slice(0, 300 - 21)
            self.assertTrue(np.array_equal(final[:, complete], ordered[:, complete]))
            self.assertGreater(int((ordered[:, complete] != coded[:, complete]).sum()), 100)
            self.assertFalse(np.array_equal(exact[:, complete], ordered[:, complete]))

    def test_visibility_of_the_banked_schedule_equals_four_and_two(self):
        # every close write and read pair is an odd number of slots apart, so
        # seeing soft writes after 5 slots and hard writes after 3 decodes as 4 and 2
        for engine in (siso.Engine(), siso.Engine().floating()):
            rng = np.random.default_rng(12)
            _, coded = stream(rng, 2)
            coded = coded[:, :300]
            received = channel.transmit(coded[0], coded[1], 13.4, rng)
            llr = np.stack(channel.llr(received, 13.4))
            if engine.fixed:
                llr = channel.quantise(llr, 0.5)
            banked, core = window.decode_lanes(llr, engine)
            earlier, _ = window.decode_lanes(llr, engine, soft_visible=4, hard_visible=2)
            self.assertEqual((window.SOFT_VISIBLE, window.HARD_VISIBLE), (5, 3))
            self.assertTrue(np.array_equal(banked, earlier))
            self.assertGreater(core.stats["soft_failures"], 0)
            self.assertGreater(int((banked[:, :279] != coded[:, :279]).sum()), 100)


class EncoderTest(unittest.TestCase):

    def test_lane_encoder_matches_transmit_model(self):
        import sys
        import pathlib
        sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
        from yf_model import tx

        rng = np.random.default_rng(2)
        info, coded = stream(rng, 1)
        encoder = tx.BraidedEncoder(60)
        for row in range(60):
            self.assertTrue(np.array_equal(encoder.encode_block_row(info[:, row]), coded[:, row]))


if __name__ == "__main__":
    unittest.main()
