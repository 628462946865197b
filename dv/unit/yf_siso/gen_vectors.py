#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : soft engine vectors from the reference model
# =============================================================================
"""Write the vector files that tb_yf_siso reads.

Each line of siso.hex is one component. From the least significant end it
holds the channel LLRs, the extrinsics and the history flags of positions 0
to 255 (5, 5 and 1 bits each, position 0 lowest), the scale value (5 bits),
the expected extrinsics (5 bits each), the expected decoded flag and two
spare zero bits. siso.count holds the number of lines. Expected values come
from yf_dec.siso.decode with the default engine.
"""

import argparse
import os
import pathlib
import sys

import numpy as np

N = 256
LLR_MIN = -15
LLR_MAX = 15
HISTORY_LLR = 31
FIELD_W = 5
SPARE_W = 2


# =============================================================================
# Model
# =============================================================================
def load_model():
    root = pathlib.Path(os.environ.get("YF_ROOT", pathlib.Path(__file__).resolve().parents[3]))
    sys.path.insert(0, str(root / "dv" / "model"))
    from yf_dec import ebch, siso  # noqa: E402

    return ebch, siso


def expected(siso, channel, extrinsic, history, scale):
    """Model outputs with history positions at r = +31 and -16 read as -15."""
    llr = np.maximum(channel, LLR_MIN).astype(np.int32)
    apriori = extrinsic.astype(np.int32).copy()
    llr[history] = HISTORY_LLR
    apriori[history] = 0

    out = np.zeros(channel.shape, dtype=np.int32)
    decoded = np.zeros(channel.shape[0], dtype=bool)
    for value in np.unique(scale):
        rows = np.nonzero(scale == value)[0]
        result, _, ok = siso.decode(llr[rows], apriori[rows], int(value), siso.Engine())
        out[rows] = result
        decoded[rows] = ok
    return out, decoded


# =============================================================================
# Components
# =============================================================================
class Stimulus:
    def __init__(self, ebch, rng):
        self.ebch = ebch
        self.rng = rng
        self.channel = []
        self.extrinsic = []
        self.history = []
        self.scale = []

    def codewords(self, count):
        info = self.rng.integers(0, 2, size=(count, self.ebch.INFO))
        return self.ebch.encode(info).astype(np.int32)

    def add(self, channel, extrinsic=None, history=None, scale=None):
        count = channel.shape[0]
        if extrinsic is None:
            extrinsic = np.zeros_like(channel)
        if history is None:
            history = np.zeros(channel.shape, dtype=bool)
        if scale is None:
            scale = self.rng.integers(0, 32, size=count)
        self.channel.append(np.clip(channel, -16, LLR_MAX).astype(np.int32))
        self.extrinsic.append(np.clip(extrinsic, LLR_MIN, LLR_MAX).astype(np.int32))
        self.history.append(history.astype(bool))
        self.scale.append(np.broadcast_to(scale, (count,)).astype(np.int32))

    def noisy(self, words, sigma, gain=4.0):
        signal = 1.0 - 2.0 * words
        received = signal + sigma * self.rng.standard_normal(words.shape)
        return np.rint(gain * received).astype(np.int32)

    def extrinsic_for(self, words, strength, spread):
        """Extrinsics that lean towards the codeword, with sign errors."""
        signal = 1 - 2 * words
        values = strength * signal + spread * self.rng.standard_normal(words.shape)
        return np.rint(values).astype(np.int32)

    def random_extrinsic(self, shape):
        return self.rng.integers(LLR_MIN, LLR_MAX + 1, size=shape)

    # -------------------------------------------------------------------------
    def channel_noise(self, count):
        for sigma in (0.3, 0.4, 0.5, 0.6, 0.75, 1.0):
            words = self.codewords(count)
            channel = self.noisy(words, sigma)
            self.add(channel, None, scale=0)
            words = self.codewords(count)
            channel = self.noisy(words, sigma)
            extrinsic = self.extrinsic_for(words, self.rng.uniform(0, 8), self.rng.uniform(2, 8))
            self.add(channel, extrinsic)
            words = self.codewords(count)
            self.add(self.noisy(words, sigma), self.random_extrinsic(words.shape))

    def undecodable(self, siso, count, batch=8000):
        """Random words that no test pattern decodes, found with the model."""
        channel = self.rng.integers(-16, LLR_MAX + 1, size=(batch, N))
        extrinsic = self.random_extrinsic(channel.shape)
        scale = self.rng.integers(0, 32)
        history = np.zeros(channel.shape, dtype=bool)
        _, decoded = expected(siso, channel, extrinsic, history, np.full(batch, scale))
        rows = np.nonzero(~decoded)[0][:count]
        self.add(channel[rows], extrinsic[rows], scale=scale)

    def directed(self):
        count = 8
        zeros = np.zeros((count, N), dtype=np.int32)

        # zero LLRs, with and without extrinsics
        self.add(zeros, scale=self.rng.integers(0, 32, size=count))
        self.add(zeros, self.random_extrinsic(zeros.shape))

        # all-equal reliabilities and ties
        for level in (1, 5, 15):
            words = self.codewords(count)
            channel = level * (1 - 2 * words)
            self.add(channel, scale=0)
            flips = self.rng.random(words.shape) < 0.02
            self.add(np.where(flips, -channel, channel), scale=0)
        words = self.codewords(count)
        channel = (1 - 2 * words) * self.rng.integers(1, 4, size=words.shape)
        self.add(channel, scale=0)

        # codewords, clean, with agreeing and with random extrinsics
        words = self.codewords(count)
        channel = (1 - 2 * words) * self.rng.integers(0, 16, size=words.shape)
        self.add(channel, scale=0)
        self.add(channel, self.extrinsic_for(words, 6, 2))
        self.add(channel, self.random_extrinsic(words.shape))

        # three errors on or next to the least reliable positions
        for near in (0, 1, 2, 3, 4, 5):
            words = self.codewords(count)
            channel = (1 - 2 * words) * self.rng.integers(6, 16, size=words.shape)
            for row in range(count):
                weak = self.rng.choice(N, size=6, replace=False)
                channel[row, weak] = (1 - 2 * words[row, weak]) * self.rng.integers(1, 3, size=6)
                errors = list(weak[:max(0, 3 - near // 2)])
                others = [p for p in range(N) if p not in weak]
                errors += list(self.rng.choice(others, size=3 - len(errors), replace=False))
                channel[row, errors] = -channel[row, errors]
            self.add(channel, scale=0)

        # extended bit among the least reliable, with errors there and nearby
        for errors in (1, 2, 3):
            words = self.codewords(2 * count)
            channel = (1 - 2 * words) * self.rng.integers(4, 16, size=words.shape)
            channel[:, N - 1] = (1 - 2 * words[:, N - 1]) * self.rng.integers(0, 3, size=2 * count)
            for row in range(2 * count):
                weak = self.rng.choice(N - 1, size=3, replace=False)
                channel[row, weak] = (1 - 2 * words[row, weak]) * self.rng.integers(1, 4, size=3)
                flips = [N - 1] + list(self.rng.choice(N - 1, size=errors - 1, replace=False))
                channel[row, flips] = -channel[row, flips]
            self.add(channel, scale=0)

        # no pattern decodes: many errors at full or mixed strength
        for strength in (12, None):
            words = self.codewords(4 * count)
            channel = (1 - 2 * words) * (strength or self.rng.integers(4, 16, size=words.shape))
            for row in range(4 * count):
                errors = self.rng.choice(N, size=self.rng.integers(12, 40), replace=False)
                channel[row, errors] = -channel[row, errors]
            self.add(channel, self.random_extrinsic(words.shape))

        # history positions at random places and as whole blocks
        words = self.codewords(4 * count)
        channel = self.noisy(words, 0.5)
        history = self.rng.random(words.shape) < 0.25
        history[:count, :128] = True
        history[count:2 * count, 128:] = True
        history[2 * count:2 * count + 2, :] = True
        self.add(channel, self.random_extrinsic(words.shape), history)

        # saturation corners
        words = self.codewords(count)
        channel = np.where(words == 1, -16, LLR_MAX)
        extrinsic = np.where(self.rng.random(words.shape) < 0.5, LLR_MAX, LLR_MIN)
        self.add(channel, extrinsic, scale=31)
        channel = np.where(self.rng.random(words.shape) < 0.5, -16, LLR_MAX)
        self.add(channel, -np.sign(channel) * LLR_MAX, scale=31)
        self.add(np.full((count, N), -16), np.full((count, N), LLR_MAX), scale=31)
        self.add(np.full((count, N), -16), np.full((count, N), LLR_MIN), scale=31)

    def arrays(self):
        return (np.concatenate(self.channel), np.concatenate(self.extrinsic),
                np.concatenate(self.history), np.concatenate(self.scale))


# =============================================================================
# Output
# =============================================================================
def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def write(out, channel, extrinsic, history, scale, result, decoded):
    total_w = 3 * N * FIELD_W + N + FIELD_W + 1 + SPARE_W
    digits = total_w // 4
    lines = []
    for row in range(channel.shape[0]):
        shift = 0
        word = 0
        for value, width in ((pack(channel[row], FIELD_W), N * FIELD_W),
                             (pack(extrinsic[row], FIELD_W), N * FIELD_W),
                             (pack(history[row], 1), N), (int(scale[row]), FIELD_W),
                             (pack(result[row], FIELD_W), N * FIELD_W), (int(decoded[row]), 1)):
            word |= value << shift
            shift += width
        lines.append(f"{word:0{digits}x}")
    (out / "siso.hex").write_text("\n".join(lines) + "\n")
    (out / "siso.count").write_text(f"{len(lines)}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=".", help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noisy", type=int, default=200, help="components per noise case")
    args = parser.parse_args()

    ebch, siso = load_model()
    rng = np.random.default_rng(args.seed)
    stimulus = Stimulus(ebch, rng)
    stimulus.directed()
    stimulus.undecodable(siso, 24)
    stimulus.channel_noise(args.noisy)
    channel, extrinsic, history, scale = stimulus.arrays()

    order = rng.permutation(channel.shape[0])
    channel, extrinsic, history, scale = channel[order], extrinsic[order], history[order], scale[order]
    result, decoded = expected(siso, channel, extrinsic, history, scale)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    write(out, channel, extrinsic, history, scale, result, decoded)
    print(f"siso: {channel.shape[0]} components, {int(decoded.sum())} decoded, "
          f"{int((~decoded).sum())} without candidate")


if __name__ == "__main__":
    main()
