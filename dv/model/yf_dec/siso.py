# =============================================================================
# siso.py : Chase-Pyndiah soft-in soft-out engine
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import ebch

LRP = 4
PATTERNS = 1 << LRP
_PATTERN_BITS = (np.arange(PATTERNS)[:, None] >> np.arange(LRP)) & 1  # [pattern, lrp]


@dataclass(frozen=True)
class Engine:
    """Engine settings. Fixed point works in LLR steps, floating point in nats."""

    fixed: bool = True
    sum_max: float = 31
    ext_max: float = 15
    beta: float = 4
    fail_value: float = 0
    step: float = 0.5

    def floating(self, bounded=True):
        """Floating-point twin: same rules and limits in nats, no rounding."""
        scale = self.step if bounded else 0
        return Engine(False, self.sum_max * scale, self.ext_max * scale,
                      self.beta * self.step, self.fail_value * self.step, 1.0)


def scale_apriori(apriori, scale, engine):
    """A-priori value times scale/16."""
    if not engine.fixed:
        return apriori * (scale / 16.0)

    # round half away from zero on the magnitude to keep both signs alike
    magnitude = (np.abs(apriori).astype(np.int32) * scale + 8) >> 4
    return np.where(apriori < 0, -magnitude, magnitude)


def soft_input(llr, apriori, scale, engine):
    """Per-position input value r = llr + scale * apriori."""
    total = llr + scale_apriori(apriori, scale, engine)
    if engine.fixed:
        total = np.clip(total, -engine.sum_max, engine.sum_max).astype(np.int32)
    elif engine.sum_max:
        total = np.clip(total, -engine.sum_max, engine.sum_max)
    return total


def decode(llr, apriori, scale, engine):
    """Decode components (shape [..., 256]).

    Returns (extrinsic, decision, ok), with the decision of the best
    candidate, or the input hard decision when no test pattern decodes.
    """
    shape = llr.shape
    llr = llr.reshape(-1, ebch.N)
    apriori = apriori.reshape(-1, ebch.N)
    count = llr.shape[0]
    rows = np.arange(count)[:, None]

    # hard decision and reliability
    value = soft_input(llr, apriori, scale, engine)
    hard = (value < 0).astype(np.uint8)
    reliability = np.abs(value)

    # least reliable positions, ties to the lower position
    order = np.argsort(reliability, axis=1, kind="stable")
    lrp = order[:, :LRP]

    # test pattern syndromes
    word, parity = ebch.syndrome(hard)
    lrp_word = ebch.SYNDROME_WORD[lrp]
    pattern_word = np.bitwise_xor.reduce(
        np.where(_PATTERN_BITS[None], lrp_word[:, None, :], 0), axis=2)
    pattern_word ^= word[:, None]
    pattern_parity = parity[:, None] ^ (_PATTERN_BITS.sum(axis=1) & 1)[None]
    ok, first, second, extended = ebch.decode_syndrome(pattern_word, pattern_parity)

    # candidate flips relative to the hard decision
    flips = np.zeros((count, PATTERNS, ebch.N), dtype=bool)
    candidate = np.arange(PATTERNS)[None, :]
    for index in range(LRP):
        flips[rows, candidate, lrp[:, index:index + 1]] ^= _PATTERN_BITS[None, :, index] == 1
    for position in (first, second):
        flips[rows, candidate, np.maximum(position, 0)] ^= position >= 0
    flips[:, :, ebch.N - 1] ^= extended

    # metric and best candidate, ties to the lower pattern
    metric = np.matmul(flips.astype(np.float64), reliability[:, :, None].astype(np.float64))[..., 0]
    if engine.fixed:
        metric = metric.astype(np.int32)
    huge = np.inf if not engine.fixed else np.iinfo(np.int32).max
    metric = np.where(ok, metric, huge)
    best = np.argmin(metric, axis=1)
    best_metric = metric[np.arange(count), best]
    best_metric = np.where(ok.any(axis=1), best_metric, 0)
    best_flips = flips[np.arange(count), best]
    decoded = ok.any(axis=1)

    # competitor per position
    differs = (flips != best_flips[:, None, :]) & ok[:, :, None]
    competitor = np.where(differs, metric[:, :, None], huge).min(axis=1)
    has_competitor = competitor != huge

    # extrinsic
    decision = hard ^ (best_flips & decoded[:, None])
    sign = 1 - 2 * decision.astype(np.int32)
    if engine.fixed:
        margin = np.where(has_competitor, competitor, best_metric[:, None]) - best_metric[:, None]
        extrinsic = np.where(has_competitor, sign * margin - value, sign * int(engine.beta))
        failed = sign * int(engine.fail_value)
        extrinsic = np.where(decoded[:, None], extrinsic, failed)
        extrinsic = np.clip(extrinsic, -engine.ext_max, engine.ext_max).astype(np.int32)
    else:
        margin = np.where(has_competitor, competitor, best_metric[:, None]) - best_metric[:, None]
        extrinsic = np.where(has_competitor, sign * margin - value, sign * engine.beta)
        extrinsic = np.where(decoded[:, None], extrinsic, sign * engine.fail_value)
        if engine.ext_max:
            extrinsic = np.clip(extrinsic, -engine.ext_max, engine.ext_max)

    return (extrinsic.reshape(shape), decision.reshape(shape),
            decoded.reshape(shape[:-1]))
