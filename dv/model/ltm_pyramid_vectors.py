#!/usr/bin/env python3
"""Input rows of stn_ltm_luma and the expected G0 to G3 streams of the luma and reduce units,
from the bit-exact model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_ltm_model as lm  # noqa: E402


def frame_shape(rng, max_width):
    # Odd level sizes come from widths and heights that are not multiples of 32.
    width = 4 * int(rng.integers(16, max_width // 4 + 1))
    height = 2 * int(rng.integers(32, 56))
    return width, height


def make_frame(rng, width, height, ppc):
    kind = rng.integers(0, 4)
    if kind == 0:
        image = rng.integers(0, 65536, size=(height, width))
    elif kind == 1:
        image = rng.integers(0, 64, size=(height, width))
    else:
        ramp = np.exp(rng.uniform(0, 11, size=(height // 8 + 1, width // 8 + 1)))
        image = np.kron(ramp, np.ones((8, 8)))[:height, :width]
        image = np.clip(image * rng.uniform(0.5, 1.5, size=image.shape), 0, 65535).astype(np.int64)
    beats = width // ppc
    pad_beat = np.full(height, beats, dtype=np.int64)
    if rng.integers(0, 3) == 0:
        for row in rng.choice(height, size=int(rng.integers(1, 6)), replace=False):
            pad_beat[row] = int(rng.integers(0, beats))
            image[row, pad_beat[row] * ppc:] = 0
    return image.astype(np.int64), pad_beat


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=8)
    parser.add_argument("--ppc", type=int, default=4)
    parser.add_argument("--max-width", type=int, default=512)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    inputs = [str(args.frames)]
    expected = []
    for _ in range(args.frames):
        width, height = frame_shape(rng, args.max_width)
        cfg = lm.default_cfg(width, height)
        if rng.integers(0, 2):
            for name in ("w00", "w01", "w10", "w11"):
                cfg[name] = int(rng.integers(0, 512))
        image, pad_beat = make_frame(rng, width, height, args.ppc)
        res = lm.process_frame(image, cfg, pad_start=pad_beat * args.ppc)
        gap = int(rng.integers(0, 3))
        inputs.append("%d %d %d %d %d %d %d" % (width, height, cfg["w00"], cfg["w01"], cfg["w10"], cfg["w11"], gap))
        for row in range(height):
            inputs.append("%x " % pad_beat[row] + " ".join("%x" % v for v in image[row]))
        for level in res.levels:
            expected.append("%d %d" % level.shape)
            expected.append(" ".join("%x" % v for v in level.reshape(-1)))

    with open(args.out + "_in.txt", "w") as handle:
        handle.write("\n".join(inputs) + "\n")
    with open(args.out + "_exp.txt", "w") as handle:
        handle.write("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()
