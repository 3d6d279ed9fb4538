#!/usr/bin/env python3
"""Level planes, raw pixels and the expected G'2, G'1, g and output pixels of the tone mapper's
collapse units and gain unit, from the bit-exact model."""
import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_ltm_model as lm  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
WIDTHS = (64, 72, 100, 232, 256)
HEIGHTS = (64, 66, 70, 78)


# CONTEXT LAYOUT
def read_layout():
    """Offsets and widths of the context fields, from the constants include files"""
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for name in ("stn_consts.vh", "stn_ltm_consts.vh"):
        with open(os.path.join(ROOT, "rtl", "include", name)) as handle:
            for line in handle:
                match = pattern.match(line.split("//")[0])
                if not match:
                    continue
                text = re.sub(r"\d*'[hdb][0-9a-fA-F_]+", "0", match.group(2))
                try:
                    values[match.group(1)] = int(eval(text, {"__builtins__": {}}, dict(values)))
                except Exception:  # noqa: BLE001
                    continue
    return values


C = read_layout()
CFG_FIELDS = [
    ("width", C["LTM_CFG_WIDTH_LSB"], C["WIDTH_W"], 1),
    ("height", C["LTM_CFG_HEIGHT_LSB"], C["HEIGHT_W"], 1),
    ("w00", C["LTM_CFG_W00_LSB"], C["LTM_LUMA_WT_W"], 1),
    ("w01", C["LTM_CFG_W01_LSB"], C["LTM_LUMA_WT_W"], 1),
    ("w10", C["LTM_CFG_W10_LSB"], C["LTM_LUMA_WT_W"], 1),
    ("w11", C["LTM_CFG_W11_LSB"], C["LTM_LUMA_WT_W"], 1),
    ("gain_min", C["LTM_CFG_GAIN_MIN_LSB"], C["LTM_GAIN_W"], 1),
    ("gain_max", C["LTM_CFG_GAIN_MAX_LSB"], C["LTM_GAIN_W"], 1),
    ("tone", C["LTM_CFG_TONE_LSB"], C["LTM_TONE_WW"], C["LTM_TONE_N"]),
    ("detail0", C["LTM_CFG_DETAIL0_LSB"], C["LTM_DETAIL_WW"], C["LTM_DETAIL_N"]),
    ("detail1", C["LTM_CFG_DETAIL1_LSB"], C["LTM_DETAIL_WW"], C["LTM_DETAIL_N"]),
    ("detail2", C["LTM_CFG_DETAIL2_LSB"], C["LTM_DETAIL_WW"], C["LTM_DETAIL_N"]),
]


def cfg_pack(cfg):
    value = 0
    for name, lsb, bits, count in CFG_FIELDS:
        items = list(cfg[name]) if count > 1 else [cfg[name]]
        for k, item in enumerate(items):
            value |= (int(item) & ((1 << bits) - 1)) << (lsb + k * bits)
    return value


# STIMULUS
def random_image(rng, width, height):
    """Smooth log-domain scene with edges and noise, so every level has detail of both signs"""
    y, x = np.mgrid[0:height, 0:width]
    stops = rng.uniform(2, 14) + rng.uniform(-4, 4) * np.sin(x / rng.uniform(4, 40) + rng.uniform(0, 6))
    stops = stops + rng.uniform(-3, 3) * (x > rng.integers(0, width)) + rng.uniform(-3, 3) * (y > rng.integers(0, height))
    stops = stops + rng.normal(0, rng.choice([0.05, 0.5, 2.0]), size=stops.shape)
    image = np.exp2(np.clip(stops, 0, 16)) - 1
    if rng.random() < 0.2:
        image[rng.random(image.shape) < 0.05] = 65535
    return np.clip(np.round(image), 0, 65535).astype(np.int64)


def random_tone(rng):
    kind = rng.integers(0, 4)
    if kind == 0:
        return lm.tone_line(1.0, float(rng.uniform(-4, 4)))
    if kind == 1:
        return lm.tone_line(float(rng.uniform(0.2, 1.2)), float(rng.uniform(-6, 6)))
    if kind == 2:
        # Offsets near the ends of the 5.12 range drive G' into its clamps.
        return lm.tone_line(1.0, float(rng.choice([-31.0, 30.0])))
    knots = rng.integers(-(1 << 17), 1 << 17, size=lm.TONE_N)
    return [int(v) for v in knots]


def random_detail(rng):
    kind = rng.integers(0, 5)
    if kind == 0:
        return lm.identity_detail()
    if kind == 1:
        return lm.detail_knee(float(rng.uniform(0.1, 1.0)), float(rng.uniform(0, 0.8)), float(rng.uniform(0.5, 2.5)))
    if kind == 2:
        # A falling last segment goes below zero and a steep one past 65535 once extended.
        knots = lm.identity_detail()
        knots[-1] = int(rng.choice([0, 65535]))
        knots[-2] = int(rng.choice([65535, 30000]))
        return knots
    if kind == 3:
        return [int(v) for v in np.sort(rng.integers(0, 65536, size=lm.DETAIL_N))]
    return [int(v) for v in rng.integers(0, 65536, size=lm.DETAIL_N)]


def random_cfg(rng, width, height):
    cfg = lm.default_cfg(width, height)
    cfg.update({"w00": int(rng.integers(0, 512)), "w01": int(rng.integers(0, 512)),
                "w10": int(rng.integers(0, 512)), "w11": int(rng.integers(0, 512)),
                "tone": [int(v) for v in np.clip(random_tone(rng), lm.GP_MIN, lm.GP_MAX)]})
    for k in range(lm.LEVELS):
        cfg["detail%d" % k] = [int(v) for v in np.clip(random_detail(rng), 0, lm.F_MAX)]
    if rng.random() < 0.3:
        cfg.update({"w00": 64, "w01": 64, "w10": 64, "w11": 64})
    limits = rng.integers(-(1 << 15), 1 << 15, size=2)
    kind = rng.integers(0, 4)
    if kind == 0:
        cfg["gain_min"], cfg["gain_max"] = -8 * lm.STOP, 8 * lm.STOP - 1
    elif kind == 1:
        cfg["gain_min"], cfg["gain_max"] = int(min(limits)), int(max(limits))
    elif kind == 2:
        cfg["gain_min"], cfg["gain_max"] = int(max(limits)), int(min(limits))
    else:
        cfg["gain_min"], cfg["gain_max"] = -2 * lm.STOP, lm.STOP
    return cfg


def hex_line(tag, values, mask):
    return tag + " " + " ".join("%x" % (int(v) & mask) for v in np.asarray(values).reshape(-1)) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=6)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    lines = []
    for index in range(args.frames):
        width = int(WIDTHS[index % len(WIDTHS)] if index < len(WIDTHS) else rng.choice(WIDTHS))
        height = int(rng.choice(HEIGHTS))
        ctx = int(rng.integers(0, 2)) if index > 1 else index
        cfg = random_cfg(rng, width, height)
        image = random_image(rng, width, height)
        res = lm.process_frame(image, cfg)
        flags = rng.random(height) < 0.2
        lines.append("F %d %d %d %x\n" % (ctx, width, height, cfg_pack(cfg)))
        lines.append(hex_line("R", flags.astype(int), 1))
        for k in (1, 2, 3):
            lines.append(hex_line("G%d" % k, res.levels[k], 0xFFFF))
        lines.append(hex_line("Q2", res.collapsed[2], 0x3FFFF))
        lines.append(hex_line("Q1", res.collapsed[1], 0x3FFFF))
        lines.append(hex_line("G0", res.levels[0], 0xFFFF))
        lines.append(hex_line("D", res.g, 0xFFFF))
        lines.append(hex_line("L", res.limited.astype(int), 1))
        lines.append(hex_line("P", image, 0xFFFF))
        lines.append(hex_line("O", res.out, 0xFFF))
        lines.append(hex_line("C", res.clamped.astype(int), 1))
    with open(args.out, "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    main()
