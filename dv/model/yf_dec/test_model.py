# =============================================================================
# test_model.py : decoder model checks against galois and a scalar engine
# =============================================================================

import unittest

import galois
import numpy as np

from . import braid, ebch, siso

BCH = galois.BCH(255, 239)


def galois_decode(words):
    """eBCH decode of hard words [n, 256] through galois plus the parity rule."""
    received = galois.GF2(words[:, :255].astype(np.int64))
    corrected, errors = BCH.decode(received, output="codeword", errors=True)
    corrected = np.array(corrected, dtype=np.uint8)
    errors = np.array(errors)
    flip = (corrected.sum(axis=1) & 1) ^ words[:, 255]
    ok = (errors >= 0) & (errors + flip <= 2)
    result = np.concatenate([corrected, (words[:, 255] ^ flip)[:, None]], axis=1)
    return ok, result.astype(np.uint8)


def random_codewords(rng, count):
    return ebch.encode(rng.integers(0, 2, (count, ebch.INFO), dtype=np.uint8))


def add_errors(rng, words, weight):
    noisy = words.copy()
    for row in range(len(words)):
        noisy[row, rng.choice(ebch.N, weight, replace=False)] ^= 1
    return noisy


# =============================================================================
# Scalar engine
# =============================================================================
# Written per component from the rules of doc/decoder.rst, with galois as t=2 core.
def scalar_engine(llr, apriori, scale, engine):
    value = []
    for position in range(ebch.N):
        if engine.fixed:
            magnitude = (abs(int(apriori[position])) * scale + 8) // 16
            scaled = -magnitude if apriori[position] < 0 else magnitude
            value.append(max(-engine.sum_max, min(engine.sum_max, int(llr[position]) + scaled)))
        else:
            item = llr[position] + apriori[position] * scale / 16
            value.append(max(-engine.sum_max, min(engine.sum_max, item)))
    hard = np.array([1 if item < 0 else 0 for item in value], dtype=np.uint8)
    reliability = [abs(item) for item in value]
    lrp = sorted(range(ebch.N), key=lambda position: (reliability[position], position))[:4]

    tests = np.repeat(hard[None], 16, axis=0)
    for pattern in range(16):
        for index in range(4):
            if pattern >> index & 1:
                tests[pattern, lrp[index]] ^= 1
    ok, candidates = galois_decode(tests)

    metrics = [sum(reliability[p] for p in range(ebch.N) if candidates[k, p] != hard[p])
               for k in range(16)]
    valid = [k for k in range(16) if ok[k]]
    if not valid:
        sign = 1 - 2 * hard.astype(int)
        return sign * engine.fail_value, hard
    best = min(valid, key=lambda k: (metrics[k], k))
    decision = candidates[best]
    extrinsic = []
    for position in range(ebch.N):
        sign = 1 - 2 * int(decision[position])
        rivals = [metrics[k] for k in valid if candidates[k, position] != decision[position]]
        if rivals:
            item = sign * (min(rivals) - metrics[best]) - value[position]
        else:
            item = sign * engine.beta
        extrinsic.append(max(-engine.ext_max, min(engine.ext_max, item)))
    return np.array(extrinsic), decision


class HardDecoderTest(unittest.TestCase):

    def test_code_matches_galois(self):
        self.assertEqual(int(BCH.extension_field.irreducible_poly), ebch.GF_POLY)
        coefficients = np.array(BCH.generator_poly.coeffs, dtype=np.int64)
        self.assertEqual(int((coefficients << np.arange(16, -1, -1)).sum()), ebch.GENERATOR)
        message = np.random.default_rng(1).integers(0, 2, (50, ebch.INFO))
        expected = np.array(BCH.encode(galois.GF2(message)), dtype=np.uint8)
        words = ebch.encode(message)
        self.assertTrue(np.array_equal(words[:, :255], expected))
        self.assertTrue(np.all(words.sum(axis=1) % 2 == 0))

    def test_decoder_matches_galois(self):
        rng = np.random.default_rng(2)
        for weight in range(6):
            words = random_codewords(rng, 400)
            noisy = add_errors(rng, words, weight)
            ok, corrected = ebch.decode_hard(noisy)
            expected_ok, expected = galois_decode(noisy)
            self.assertTrue(np.array_equal(ok, expected_ok), weight)
            self.assertTrue(np.array_equal(corrected[ok], expected[ok]), weight)
            self.assertTrue(np.array_equal(corrected[~ok], noisy[~ok]), weight)
            if weight <= 2:
                self.assertTrue(ok.all() and np.array_equal(corrected, words), weight)
            if weight == 3:
                self.assertFalse(ok.any())

    def test_all_single_and_double_errors(self):
        first, second = np.triu_indices(ebch.N, k=1)
        noisy = np.zeros((len(first) + ebch.N, ebch.N), dtype=np.uint8)
        noisy[np.arange(len(first)), first] = 1
        noisy[np.arange(len(first)), second] = 1
        noisy[len(first) + np.arange(ebch.N), np.arange(ebch.N)] = 1
        ok, corrected = ebch.decode_hard(noisy)
        self.assertTrue(ok.all())
        self.assertFalse(corrected.any())


class EngineTest(unittest.TestCase):

    def test_against_scalar_engine(self):
        rng = np.random.default_rng(3)
        words = random_codewords(rng, 60)
        for engine in (siso.Engine(), siso.Engine(fail_value=3), siso.Engine().floating()):
            for scale in (0, 8, 13, 31):
                llr = (1 - 2 * words.astype(np.float64)) * 4 + rng.normal(0, 6, words.shape)
                apriori = rng.normal(0, 8, words.shape)
                if engine.fixed:
                    llr = np.clip(np.rint(llr), -15, 15).astype(np.int32)
                    apriori = np.clip(np.rint(apriori), -15, 15).astype(np.int32)
                extrinsic, decision, _ = siso.decode(llr, apriori, scale, engine)
                for row in range(len(words)):
                    expected, expected_decision = scalar_engine(llr[row], apriori[row], scale, engine)
                    self.assertTrue(np.array_equal(decision[row], expected_decision))
                    self.assertTrue(np.allclose(extrinsic[row], expected, rtol=0, atol=1e-9))

    def test_codeword_is_kept(self):
        rng = np.random.default_rng(4)
        words = random_codewords(rng, 200)
        sign = 1 - 2 * words.astype(np.int32)
        llr = sign * rng.integers(0, 16, words.shape)
        llr[words == 1] = np.minimum(llr[words == 1], -1)
        apriori = np.zeros_like(llr)
        for scale in (8, 10, 12, 31, 8, 10, 12):
            extrinsic, decision, ok = siso.decode(llr, apriori, scale, siso.Engine())
            self.assertTrue(ok.all())
            self.assertTrue(np.array_equal(decision, words))
            self.assertTrue(np.all(sign * extrinsic >= 0))
            apriori = extrinsic

    def test_zero_input(self):
        zero = np.zeros((1, ebch.N), dtype=np.int32)
        extrinsic, decision, ok = siso.decode(zero, zero, 8, siso.Engine())
        self.assertTrue(ok.all())
        self.assertFalse(decision.any())
        self.assertTrue(np.all(extrinsic >= 0))

    def test_fixed_and_float_agree_on_integers(self):
        rng = np.random.default_rng(5)
        words = random_codewords(rng, 300)
        llr = np.clip(np.rint((1 - 2 * words) * 3 + rng.normal(0, 6, words.shape)), -15, 15)
        apriori = rng.integers(-15, 16, words.shape)
        fixed = siso.Engine()
        floating = fixed.floating()
        extrinsic, decision, _ = siso.decode(llr.astype(np.int32), apriori, 16, fixed)
        extrinsic_float, decision_float, _ = siso.decode(llr * fixed.step, apriori * fixed.step,
                                                         16, floating)
        self.assertTrue(np.array_equal(decision, decision_float))
        self.assertTrue(np.allclose(extrinsic * fixed.step, extrinsic_float))


class BraidTest(unittest.TestCase):

    def test_components_are_codewords(self):
        rng = np.random.default_rng(6)
        rows = 40
        info = rng.integers(0, 2, (2, 2 * rows * braid.B * braid.INFO_COLUMNS), dtype=np.uint8)
        coded = braid.encode(braid.split_lanes(info)).reshape(4, -1)
        array = np.concatenate([np.zeros((4, braid.SPAN * braid.ROW_BITS), np.uint8), coded], axis=1)
        for block_row in range(rows):
            word, parity = ebch.syndrome(array[:, braid.component_index(block_row)])
            self.assertFalse(word.any() or parity.any())

    def test_every_bit_in_two_components(self):
        rows = 30
        hits = np.zeros((braid.SPAN + rows) * braid.ROW_BITS, dtype=np.int64)
        for block_row in range(rows):
            np.add.at(hits, braid.component_index(block_row), 1)
        # block rows 0 to rows-22 have both partners inside the stream
        inner = hits[braid.SPAN * braid.ROW_BITS:rows * braid.ROW_BITS]
        self.assertTrue(np.all(inner == 2))

    def test_clean_stream_decodes(self):
        rng = np.random.default_rng(7)
        rows = 30
        info = rng.integers(0, 2, (1, 2 * rows * braid.B * braid.INFO_COLUMNS), dtype=np.uint8)
        coded = braid.encode(braid.split_lanes(info))[0]
        llr = (1 - 2 * coded.astype(np.int32)) * 15
        hard = braid.Decoder(siso.Engine()).run(llr)
        self.assertTrue(np.array_equal(hard, coded))


if __name__ == "__main__":
    unittest.main()
