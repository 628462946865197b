# =============================================================================
# test_stc_flags.py : staircase row flags on rows left in error
# =============================================================================

import unittest

from . import stc_dec_rx

ESN0_DB = 13.85

# (variant, seed of make ber-stc, frames, block, row)
CASES = (
    ("fixed", 3_385_003, 5, 31, 7),
    ("float", 3_385_000, 3, 17, 292),
)


class RowsInError(unittest.TestCase):
    """Rows that a row component decoded into another codeword leaves in
    error. Their row components pass, so only a failed column component can
    flag them, while other row components of the block fail too. The frames
    of the run are cut after the block leaves, which keeps its decisions."""

    def test_flagged(self):
        for variant, seed, frames, block, row in CASES:
            with self.subTest(variant=variant, seed=seed, block=block, row=row):
                counts = stc_dec_rx.trial(ESN0_DB, frames, seed, fixed=variant == "fixed",
                                          watch=[(block, row)])
                self.assertEqual(len(counts["watched"]), 1)
                state = counts["watched"][0]
                self.assertTrue(state["in_error"], state)
                self.assertFalse(state["row_flag"], state)
                self.assertGreater(state["failed_rows"], 0, state)
                self.assertTrue(state["flagged"], state)
                self.assertEqual(counts["unflagged_error_rows"], 0, counts["missed"])


if __name__ == "__main__":
    unittest.main()
