#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_model as m  # noqa: E402
from scenario import Scenes, noise_knots, range_knots, spatial_weights  # noqa: E402

ADDR_WIDTH = 32
FILTERED_BITS = 16                   # 12.4 filtered pixel of the spatial filter


def hex_of(value, bits):
    return "%0*x" % ((bits + 3) // 4, value)


def pack_pixels(pixels, bits=12):
    value = 0
    for index, pixel in enumerate(pixels):
        value |= int(pixel) << (bits * index)
    return value


# CONTEXTS

def random_context(rng, width=64, height=16):
    cfg = m.default_cfg()
    cfg.update({
        "width": width, "height": height, "phase": int(rng.integers(4)),
        "motion_shift": int(rng.integers(8)), "seq": int(rng.integers(16)),
        "base0": int(rng.integers(1 << 28)) << 4, "base1": int(rng.integers(1 << 28)) << 4,
        "spatial_en": int(rng.random() < 0.9), "temporal_en": 1,
    })
    style = rng.integers(4)
    if style == 0:
        cfg["spatial_w"] = spatial_weights(float(rng.uniform(1.0, 6.0)))
        cfg["noise"] = noise_knots(float(rng.uniform(0.5, 8.0)), float(rng.uniform(0.0, 2.0)))
        cfg["range"] = range_knots(float(rng.uniform(0.5, 3.0)))
    elif style == 1:
        cfg["spatial_w"] = [int(v) for v in rng.integers(0, 256, m.SPATIAL_N)]
        cfg["noise"] = [int(v) for v in rng.integers(0, 4096, m.NOISE_N)]
        cfg["range"] = [int(v) for v in rng.integers(0, 256, m.RANGE_N)]
    elif style == 2:
        # small sigmas hit the clamp at 1.0 DN
        cfg["spatial_w"] = [int(v) for v in rng.integers(0, 256, m.SPATIAL_N)]
        cfg["noise"] = [int(v) for v in rng.integers(0, 24, m.NOISE_N)]
        cfg["range"] = sorted((int(v) for v in rng.integers(0, 256, m.RANGE_N)), reverse=True)
    else:
        # no weight for the center and none at large differences
        cfg["spatial_w"] = [int(v) for v in rng.integers(0, 256, m.SPATIAL_N)]
        cfg["spatial_w"][12] = 0
        cfg["noise"] = [int(v) for v in rng.integers(16, 64, m.NOISE_N)]
        cfg["range"] = range_knots(float(rng.uniform(0.3, 1.0)))
        cfg["range"][16] = 0
    if rng.random() < 0.05:
        cfg["spatial_w"] = [0] * m.SPATIAL_N
    return cfg


# SPATIAL FILTER VECTORS

def random_window(rng, ppc):
    rows, cols = 5, ppc + 8
    kind = rng.integers(7)
    if kind == 0:
        return rng.integers(0, 4096, (rows, cols))
    if kind == 1:
        return np.full((rows, cols), int(rng.choice([0, 4095, int(rng.integers(4096))])))
    if kind == 2:
        low, high = sorted(rng.integers(0, 4096, 2))
        window = np.full((rows, cols), low)
        if rng.random() < 0.5:
            window[:, int(rng.integers(1, cols)):] = high
        else:
            window[int(rng.integers(1, rows)):, :] = high
        return window
    if kind == 3:
        return np.clip(4095 - rng.integers(0, 40, (rows, cols)) * rng.integers(0, 2, (rows, cols)), 0, 4095)
    if kind == 4:
        level = int(rng.integers(0, 4096))
        return np.clip(np.round(level + rng.standard_normal((rows, cols)) * rng.uniform(1, 60)), 0, 4095)
    if kind == 5:
        # a lone outlier against a flat field drops every tap at large differences
        window = np.full((rows, cols), int(rng.integers(0, 200)))
        window[2, 4:4 + ppc] = 4095
        return window
    return np.where(rng.random((rows, cols)) < 0.5, 0, 4095)


def snr_expected(window, cfg, ppc):
    window = window.astype(np.int64)
    centers = window[2, 4:4 + ppc]
    taps = []
    for i in range(-2, 3):
        for j in range(-2, 3):
            taps.append(np.array([window[2 + i, p + 4 + 2 * j] for p in range(ppc)]))
    return m.spatial_from_taps(centers, taps, cfg)


def gen_snr(args):
    rng = np.random.default_rng(args.seed)
    cfg_bits = m.cfg_width(ADDR_WIDTH)
    win_bits = 5 * (args.ppc + 8) * 12
    lines = []
    cfg = None
    for index in range(args.count):
        if cfg is None or rng.random() < 0.04:
            cfg = random_context(rng)
            lines.append("C " + hex_of(m.cfg_pack(cfg, ADDR_WIDTH), cfg_bits))
        window = random_window(rng, args.ppc)
        expected = snr_expected(window, cfg, args.ppc)
        lines.append("V %s %s" % (hex_of(pack_pixels(window.reshape(-1)), win_bits),
                                  hex_of(pack_pixels(expected, FILTERED_BITS), FILTERED_BITS * args.ppc)))
    return lines


# MOTION SEARCH VECTORS

def me_frame(rng, scenes, search_range):
    width = int(rng.integers(4, 17)) * 4
    height = int(rng.integers(4, 21)) * 2
    reference = scenes.texture(height, width, amplitude=float(rng.uniform(200, 1500)),
                               smooth=int(rng.integers(1, 3)))
    style = rng.integers(4)
    if style == 3:
        current = rng.integers(0, 4096, (height, width))
    else:
        rows, cols = m.block_grid(height, width)
        if style == 0:
            vy = np.full((rows, cols), 2 * int(rng.integers(-search_range, search_range + 1)))
            vx = np.full((rows, cols), 2 * int(rng.integers(-search_range, search_range + 1)))
        else:
            vy = 2 * rng.integers(-search_range, search_range + 1, (rows, cols))
            vx = 2 * rng.integers(-search_range, search_range + 1, (rows, cols))
        y = np.arange(height)[:, None]
        x = np.arange(width)[None, :]
        ry = np.clip(y + vy[y // 8, x // 8], 0, height - 1)
        rx = np.clip(x + vx[y // 8, x // 8], 0, width - 1)
        current = reference[ry, rx]
        if style == 2:
            current = scenes.noisy(current, float(rng.uniform(1, 80)))
    return width, height, current.astype(np.int64), reference.astype(np.int64)


def gen_me(args):
    rng = np.random.default_rng(args.seed)
    scenes = Scenes(rng)
    cfg_bits = m.cfg_width(ADDR_WIDTH)
    lines = []
    for index in range(args.count):
        width, height, current, reference = me_frame(rng, scenes, args.sr)
        cfg = random_context(rng, width, height)
        cfg["ref_present"] = 1
        cfg["ref_valid"] = int(rng.random() < 0.85)
        cfg["force_zero"] = int(rng.random() < 0.1)
        cfg["zero_bias"] = int(rng.choice([0, 0, int(rng.integers(1, 400)), int(rng.integers(1 << 18))]))
        bad = np.zeros(height, dtype=bool)
        if cfg["ref_valid"] and rng.random() < 0.3:
            bad[rng.integers(0, height, int(rng.integers(1, 3)))] = True
        dy, dx, best = m.motion_search(current, reference, args.sr, cfg["zero_bias"],
                                       cfg["force_zero"] or not cfg["ref_valid"])
        poisoned = m.poisoned_block_rows(bad, args.sr) if cfg["ref_valid"] else np.zeros(dy.shape[0], bool)
        lines.append("C " + hex_of(m.cfg_pack(cfg, ADDR_WIDTH), cfg_bits))
        lines.append("F %d %d" % (width, height))
        for y in range(height):
            lines.append("CUR %d %s" % (y, hex_of(pack_pixels(current[y]), 12 * width)))
        for y in range(height):
            lines.append("REF %d %s" % (y, hex_of(pack_pixels(reference[y]), 12 * width)))
        for y in np.nonzero(bad)[0]:
            lines.append("POISON %d" % y)
        rows, cols = dy.shape
        for k in range(rows):
            for j in range(cols):
                lines.append("VEC %d %d %d %d %d" % (k, j, 2 * dy[k, j], 2 * dx[k, j], int(poisoned[k])))
        if cfg["ref_valid"]:
            for k in range(rows):
                if poisoned[k]:
                    continue
                for j in range(cols):
                    lines.append("SAD %d %d %d" % (k, j, best[k, j]))
    return lines


def main():
    parser = argparse.ArgumentParser(description="Vectors for the unit testbenches")
    sub = parser.add_subparsers(dest="unit", required=True)
    snr = sub.add_parser("snr")
    snr.add_argument("--seed", type=int, default=1)
    snr.add_argument("--count", type=int, default=1000)
    snr.add_argument("--ppc", type=int, default=4)
    snr.add_argument("--out", required=True)
    me = sub.add_parser("me")
    me.add_argument("--seed", type=int, default=1)
    me.add_argument("--count", type=int, default=40, help="frames")
    me.add_argument("--ppc", type=int, default=4)
    me.add_argument("--sr", type=int, default=2)
    me.add_argument("--out", required=True)
    args = parser.parse_args()
    lines = gen_snr(args) if args.unit == "snr" else gen_me(args)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
