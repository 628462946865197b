# =============================================================================
# test_gang.py : checks of the 800G pair model
# =============================================================================

import unittest

import numpy as np

from . import galois_check, gang, rx, rx_check, tx

FRAMES = 3


def pair_stimuli(lines, skews, start, rng=None, gap_percent=0):
    """Clean LLR streams of both lines from bit `start`, each line delayed by
    its skew in beats, with random gaps."""
    stimuli = {}
    cycles = {}
    beats = {}
    for role in gang.ROLES:
        flat = rx.clean_llrs(lines[role].reshape(-1))[start:]
        count = len(flat) // tx.BEAT_W
        beats[role] = flat[:count * tx.BEAT_W].reshape(count, tx.BEAT_W)
        steps = np.ones(count, dtype=np.int64)
        if gap_percent:
            steps += (rng.random(count) < gap_percent / 100).astype(np.int64)
        cycles[role] = 10 + skews[role] + np.cumsum(steps) - 1
    end = max(int(c[-1]) for c in cycles.values()) + 400
    for role in gang.ROLES:
        stimuli[role] = rx_check.stimulus_from(cycles[role], beats[role], [("start", 0)], end)
    return stimuli


def random_pair(seed, frames=FRAMES):
    rng = np.random.default_rng(seed)
    host = {role: rng.integers(0, 2, size=(frames * tx.FRAME_HOST_BEATS, tx.BEAT_W),
                               dtype=np.uint8) for role in gang.ROLES}
    lines = dict(zip(gang.ROLES, gang.pair_lines(host["p"], host["s"])))
    return rng, host, lines


class Exchange(unittest.TestCase):

    def test_component_share(self):
        """Every complete component of both codes has exactly 128 of its 256
        bits on each line."""
        share = gang.component_line_share(frames=2)
        self.assertEqual(share.shape, (tx.LANES, 2 * tx.BLOCK_ROWS_PER_FRAME - tx.SPAN, tx.B))
        self.assertTrue(np.all(share == 128), np.unique(share))

    def test_groups(self):
        counts = [int(gang.exchanged_groups(beat).sum()) for beat in range(tx.FRAME_BEATS)]
        self.assertEqual(list(np.flatnonzero(gang.exchanged_groups(0))), [27, 29])
        self.assertEqual(set(counts[1:]), {15, 16})

    def test_lane_mask(self):
        """The lane mask of the receive exchange marks the same bits as the
        line mask of the transmit exchange, seen through the framer."""
        data = gang.DATA_MASK.astype(np.int8)
        for beat in range(tx.FRAME_BEATS):
            fec = data[beat, tx.PAD_END:] if beat == 0 else data[beat]
            lanes = np.zeros((tx.LANES, rx.LANE_BEAT), dtype=np.int8)
            lanes[:, :len(fec) // 2] = tx.lanes_from_fec(fec)
            self.assertTrue(np.array_equal(lanes.astype(bool), gang.LANE_MASK[beat]), beat)


class Transmit(unittest.TestCase):

    def test_round_trip(self):
        """Undoing the exchange gives the lines of two instances alone, whose
        components pass galois, and each line carries its FAW and counter."""
        _, host, lines = random_pair(1, frames=2)
        own = dict(zip(gang.ROLES, gang.own_codes(lines["p"], lines["s"])))
        for role in gang.ROLES:
            alone = tx.model_line(host[role], len(lines[role]))
            self.assertTrue(np.array_equal(own[role], alone), role)
            array, complete = tx.lane_arrays_from_line(own[role])
            words, _ = galois_check.components_from_array(array, complete)
            self.assertGreater(len(words), 0)
            self.assertEqual(len(galois_check.check_components(words)), 0)
            for frame in range(2):
                first = lines[role][frame * tx.FRAME_BEATS]
                self.assertTrue(np.array_equal(first[tx.DATA_POSITIONS[:tx.FAW_W]],
                                               gang.FAW_BITS[role]))
                llr = rx.clean_llrs(first[tx.DATA_POSITIONS])
                self.assertEqual(gang.read_count(llr), frame)
        self.assertFalse(np.array_equal(lines["p"], own["p"]))


class Receive(unittest.TestCase):

    def run_pair(self, skews, seed=2, gap_percent=0, frames=FRAMES):
        rng, host, lines = random_pair(seed, frames)
        start = 300 * tx.BEAT_W + 77
        stimuli = pair_stimuli(lines, skews, start, rng, gap_percent)
        return host, gang.PairModel().run(stimuli)

    def test_clean_round_trip(self):
        """A clean pair with skew and gaps on both lines returns the host
        data of both halves exactly, apart from the flagged history beats."""
        host, pair = self.run_pair({"p": 12, "s": 3}, gap_percent=2)
        self.assertEqual(len(pair.locks), 1)
        self.assertLessEqual(abs(pair.locks[0]["lead"]), gang.LEAD_MAX)
        views, expected = gang.predict(pair, [])
        for role in gang.ROLES:
            clean = [beat for beat in expected[role] if not beat.flag]
            self.assertGreater(len(clean), tx.FRAME_HOST_BEATS // 2)
            for beat in expected[role]:
                sent = host[role][(pair.locks[0]["count"] + beat.frame) * tx.FRAME_HOST_BEATS +
                                  beat.position]
                if not beat.flag:
                    self.assertTrue(np.array_equal(beat.data, sent), (role, beat.position))
            self.assertTrue(all(beat.flag for beat in expected[role] if beat.frame == 0 and
                                beat.position < 10))

        # counts by line add up to the counts of both decoders
        rows = gang.line_rows(views)
        by_line = sum(row[1] + row[2] for role in gang.ROLES for row in rows[role])
        by_code = sum(int(h.ones + h.zeros) for role in gang.ROLES for h in views[role].handovers)
        self.assertEqual(by_line, by_code)

    def test_lead(self):
        """The pair locks with a lead of 32 beats, and never with 33 or with a
        skew of one frame plus 10 beats, which sets the LEAD cause."""
        for skews, locks in (({"p": 0, "s": 32}, True), ({"p": 33, "s": 0}, False),
                             ({"p": 0, "s": tx.FRAME_BEATS + 10}, False)):
            with self.subTest(skews=skews):
                _, pair = self.run_pair(skews, frames=4)
                self.assertEqual(bool(pair.locks), locks)
                leads = [kind for _, kind, _ in pair.events if kind == "lead"]
                self.assertEqual(bool(leads), not locks)
                if locks:
                    self.assertEqual(pair.locks[0]["lead"], skews["s"] - skews["p"])

    def test_swapped_lines(self):
        """With each line on the port of the other role neither framer
        finds its FAW, so no line has a position and the pair never locks."""
        _, _, lines = random_pair(2)
        stimuli = pair_stimuli({"p": lines["s"], "s": lines["p"]}, {"p": 0, "s": 0},
                               300 * tx.BEAT_W + 77)
        pair = gang.PairModel().run(stimuli)
        for role in gang.ROLES:
            self.assertEqual(pair.framers[role].locks, [], role)
        self.assertEqual((pair.locks, pair.leads, pair.events, pair.beats), ([], [], [], []))

    def test_arrival_limit(self):
        """The last cycle in which a host beat can enter the FIFO lies a fixed
        number of cycles after its completion for each position, within the
        latency limit, with or without line gaps."""
        fixed = {}
        for gap_percent in (0, 3):
            with self.subTest(gap_percent=gap_percent):
                rng, _, lines = random_pair(2)
                stimuli = pair_stimuli(lines, {"p": 6, "s": 0}, 300 * tx.BEAT_W + 77, rng,
                                       gap_percent)
                pair = gang.PairModel().run(stimuli)
                _, expected = gang.predict(pair, [])
                arrival = gang.ArrivalLimit(pair, stimuli)
                for beat in expected["p"]:
                    after = arrival(beat) - beat.cycle
                    self.assertGreater(after, 0)
                    self.assertLess(after, gang.LATENCY_LIMIT)
                    self.assertEqual(fixed.setdefault(beat.position, after), after,
                                     (gap_percent, beat.frame, beat.position))
        self.assertGreater(len(fixed), tx.FRAME_HOST_BEATS // 2)

    def test_stop_drop(self):
        """Where a host beat left out after the last received beat of its run
        can be counted, and whether it must be."""
        def beat(cycle, end):
            return rx_check.Expected(0, 0, 0, 0, None, 0, cycle, False, end,
                                     None if end is None else "stop")

        def arrival(item):
            return item.cycle + 40

        self.assertEqual(gang.stop_drop(beat(1000, 1100), True, arrival), ((1000, 1100), True))
        self.assertEqual(gang.stop_drop(beat(1000, 1100), False, arrival), ((1000, 1100), False))
        self.assertEqual(gang.stop_drop(beat(1000, 1041), True, arrival), ((1000, 1041), False))
        self.assertEqual(gang.stop_drop(beat(1000, 1043), True, arrival), ((1000, 1043), True))
        self.assertEqual(gang.stop_drop(beat(1000, 1100), True, arrival, resets=[1098]),
                         ((1000,), False))
        self.assertEqual(gang.stop_drop(beat(1000, 1100), True, arrival, resets=[900]),
                         ((1000, 1100), True))
        self.assertEqual(gang.stop_drop(beat(1000, 5000), True, arrival, empty=[3590]),
                         ((1000,), True))
        self.assertEqual(gang.stop_drop(beat(1000, 5000), True, arrival, empty=[1020]),
                         ((1000, 5000), True))
        self.assertEqual(gang.stop_drop(beat(1000, 3500), True, arrival, empty=[3590]),
                         ((1000, 3500), True))
        self.assertEqual(gang.stop_drop(beat(1000, None), True, arrival), ((1000,), False))

    def test_noisy_line(self):
        """With the secondary's line noisy, its counts by line hold the
        corrections. The primary's count nothing once the rows that the
        history of the lock disturbs have left."""
        rng, host, lines = random_pair(4)
        start = 100 * tx.BEAT_W
        stimuli = pair_stimuli(lines, {"p": 0, "s": 5}, start)
        flat = lines["s"].reshape(-1)[start:]
        noisy = rx.awgn_llrs(flat, 15.0, rng)
        count = len(noisy) // tx.BEAT_W
        stimuli["s"].llr = noisy[:count * tx.BEAT_W].reshape(count, tx.BEAT_W)
        pair = gang.PairModel().run(stimuli)
        views, expected = gang.predict(pair, [])
        rows = gang.line_rows(views)
        late = {role: sum(row[1] + row[2] for row in rows[role][3 * tx.SPAN:])
                for role in gang.ROLES}
        self.assertEqual(late["p"], 0)
        self.assertGreater(late["s"], 100)
        for role in gang.ROLES:
            self.assertTrue(any(not beat.flag for beat in expected[role]))


if __name__ == "__main__":
    unittest.main()
