#!/usr/bin/env python3
"""Window beats of both HDR rings and the expected motion weights, merged pixels and
statistics events of stn_hdr_motion and stn_hdr_merge, from the bit-exact model."""
import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_hdr_model as hm  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PIX_W = 12
OUT_W = 16
WEIGHT_W = 11
HALF = 3
WIN_ROWS = 2 * HALF + 1


# CONTEXT LAYOUT
def read_layout():
    """Offsets and widths of the context fields, from the constants include file"""
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for name in ("stn_consts.vh", "stn_hdr_consts.vh"):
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
    ("width", C["HDR_CFG_WIDTH_LSB"], C["WIDTH_W"], 1),
    ("height", C["HDR_CFG_HEIGHT_LSB"], C["HEIGHT_W"], 1),
    ("mode", C["HDR_CFG_MODE_LSB"], C["HDR_MODE_W"], 1),
    ("motion_en", C["HDR_CFG_MOTION_EN"], 1, 1),
    ("black_hg", C["HDR_CFG_BLACK_HG_LSB"], PIX_W, 1),
    ("black_lg", C["HDR_CFG_BLACK_LG_LSB"], PIX_W, 1),
    ("ratio", C["HDR_CFG_R_LSB"], C["HDR_R_W"], 1),
    ("clip", C["HDR_CFG_CLIP_LSB"], C["HDR_CLIP_W"], 1),
    ("sat_lut", C["HDR_CFG_SAT_LSB"], C["HDR_SAT_WW"], C["HDR_SAT_N"]),
    ("noise_lut", C["HDR_CFG_NOISE_LSB"], C["HDR_NOISE_WW"], C["HDR_NOISE_N"]),
    ("motion_lut", C["HDR_CFG_MOTION_LSB"], C["HDR_MOTION_WW"], C["HDR_MOTION_N"]),
]


def cfg_pack(cfg):
    value = 0
    for name, lsb, bits, count in CFG_FIELDS:
        items = list(cfg[name]) if count > 1 else [cfg[name]]
        if len(items) != count:
            raise ValueError("%s has %d entries" % (name, len(items)))
        for k, item in enumerate(items):
            value |= (int(item) & ((1 << bits) - 1)) << (lsb + k * bits)
    return value, C["HDR_CFG_W"]


# STIMULUS
def random_cfg(rng, width, height):
    ratio = float(rng.choice([1.0, 16.0, rng.uniform(1.0, 16.0), rng.uniform(2.0, 8.0)]))
    sensor = hm.Sensor(ratio=ratio, read_hg=float(rng.uniform(0.5, 6)), read_lg=float(rng.uniform(0.5, 6)),
                       black_hg=int(rng.integers(0, 256)), black_lg=int(rng.integers(0, 256)))
    cfg = sensor.cfg(width=width, height=height)
    if rng.random() < 0.15:
        cfg["ratio"] = int(rng.integers(hm.R_MIN, hm.R_MAX + 1))
    cfg["mode"] = int(rng.choice([0, 0, 0, 3, 1, 2]))
    cfg["motion_en"] = int(rng.random() < 0.9)
    cfg["clip"] = int(rng.choice([hm.CLIP_RESET, 4095, int(rng.integers(0, 4096))], p=[0.5, 0.2, 0.3]))
    if rng.random() < 0.03:
        cfg["clip"] = 0
    flat = float(rng.choice([0.0, rng.uniform(0.0, 1.0), rng.uniform(0.0, 2.5)]))
    cfg["motion_lut"] = hm.motion_knots(flat=flat, zero=float(rng.uniform(flat + 0.25, 4.0)))
    # the sensor's noise, scaled so that q spreads over the motion table
    scale = float(rng.uniform(0.2, 3.0))
    cfg["noise_lut"] = [int(min(4095, round(v * scale))) for v in sensor.noise_knots(cfg["clip"])]
    style = int(rng.integers(5))
    if style == 1:
        cfg["sat_lut"] = [int(v) for v in rng.integers(0, 1025, hm.SAT_N)]
        cfg["noise_lut"] = [int(v) for v in rng.integers(0, 4096, hm.NOISE_N)]
        cfg["motion_lut"] = [int(v) for v in rng.integers(0, 1025, hm.MOTION_N)]
    elif style == 2:
        # sigmas near their floor, so one DN of SL moves q by many steps
        cfg["noise_lut"] = [int(v) for v in rng.integers(0, 40, hm.NOISE_N)]
        cfg["sat_lut"] = hm.sat_knots(knee=int(rng.integers(0, 3800)), zero=4000)
    elif style == 3:
        # wide sigmas, q spread over the whole table
        cfg["noise_lut"] = [int(v) for v in rng.integers(200, 4096, hm.NOISE_N)]
        cfg["motion_lut"] = sorted((int(v) for v in rng.integers(0, 1025, hm.MOTION_N)), reverse=True)
    elif style == 4:
        cfg["black_hg"] = int(rng.choice([0, 4095, int(rng.integers(0, 4096))]))
        cfg["black_lg"] = int(rng.choice([0, 4095, int(rng.integers(0, 4096))]))
        cfg["sat_lut"] = [1024] * hm.SAT_N
    return cfg, sensor


def random_frames(rng, sensor, height, width):
    shape = (height, width)
    kind = int(rng.choice(6, p=[0.1, 0.35, 0.3, 0.1, 0.1, 0.05]))
    if kind == 0:
        hg = rng.integers(0, 4096, shape)
        lg = rng.integers(0, 4096, shape)
    elif kind == 1:
        # a smooth scene, static or moving between the captures
        level = rng.choice([rng.uniform(0, 200), rng.uniform(0, 6000)])
        ys, xs = np.mgrid[0:height, 0:width]
        scene = level * (1 + 0.5 * np.sin(xs / rng.uniform(1, 8) + ys / rng.uniform(1, 8)))
        late = scene
        if rng.random() < 0.5:
            late = np.roll(scene, int(rng.integers(1, 5)), axis=1)
        hg, lg = sensor.capture(scene, rng, lg_scene=late)
    elif kind == 2:
        # an object that moves, with the rest static
        scene = np.full(shape, rng.uniform(20, 3000))
        late = scene.copy()
        y0 = int(rng.integers(0, height - 2))
        x0 = int(rng.integers(0, width - 4))
        scene[y0:y0 + 3, x0:x0 + 4] += rng.uniform(0, 400)
        late[y0:y0 + 3, max(0, x0 - 3):x0 + 1] += rng.uniform(0, 400)
        hg, lg = sensor.capture(scene, rng, noise=rng.random() < 0.7, lg_scene=late)
    elif kind == 3:
        # extremes, including both streams at full scale and at zero
        hg = rng.choice([0, 1, 255, 256, 4095, 3968, 2048], shape)
        lg = rng.choice([0, 1, 255, 4095, 2048], shape)
    elif kind == 4:
        # HG saturated over part of the frame
        scene = rng.uniform(0, 20000) * np.ones(shape)
        scene[:, : int(rng.integers(1, width))] = rng.uniform(4000, 60000)
        hg, lg = sensor.capture(scene, rng)
    else:
        hg = np.full(shape, int(rng.integers(0, 4096)))
        lg = np.full(shape, int(rng.integers(0, 4096)))
        spots = rng.random(shape) < 0.1
        hg = np.where(spots, rng.integers(0, 4096, shape), hg)
    return np.asarray(hg, dtype=np.int64), np.asarray(lg, dtype=np.int64)


def random_flags(rng, height):
    hg_flag = np.zeros(height, dtype=bool)
    lg_flag = np.zeros(height, dtype=bool)
    pick = rng.random()
    if pick < 0.1:
        hg_flag = rng.random(height) < 0.2
        lg_flag = rng.random(height) < 0.2
    elif pick < 0.13:
        hg_flag[:] = True
    elif pick < 0.16:
        lg_flag[:] = True
    elif pick < 0.2:
        lg_flag[int(rng.integers(0, height)):] = True
    return hg_flag, lg_flag


def pack(values, bits):
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << bits) - 1)) << (i * bits)
    return word


def frame_lines(rng, index, ppc):
    width = 4 * int(rng.integers(4, 17))
    height = 2 * int(rng.integers(4, 9))
    if rng.random() < 0.1:
        width = 16
    if rng.random() < 0.1:
        height = 8
    cfg, sensor = random_cfg(rng, width, height)
    hg, lg = random_frames(rng, sensor, height, width)
    hg_flag, lg_flag = random_flags(rng, height)
    result = hm.merge_frame(cfg, hg, lg, hg_flag.copy(), lg_flag.copy())
    out = np.asarray(result["out"], dtype=np.int64)
    wm = np.asarray(result["wm"], dtype=np.int64)
    wsat = np.asarray(result["wsat"], dtype=np.int64)

    value, bits = cfg_pack(cfg)
    lines = ["F %d %0*x" % (index % 2, (bits + 3) // 4, value)]
    beats = width // ppc
    win_digits = (WIN_ROWS * ppc * PIX_W + 3) // 4
    rows = hm.mirror_rows(height, HALF)
    for row in range(height):
        sources = [int(rows[row + i]) for i in range(WIN_ROWS)]
        hg_flags = pack([hg_flag[s] for s in sources], 1)
        lg_flags = pack([lg_flag[s] for s in sources], 1)
        for beat in range(beats):
            cols = slice(beat * ppc, beat * ppc + ppc)
            hg_window = pack([v for s in sources for v in hg[s, cols]], PIX_W)
            lg_window = pack([v for s in sources for v in lg[s, cols]], PIX_W)
            sof = row == 0 and beat == 0
            sol = beat == 0
            eol = beat == beats - 1
            eof = eol and row == height - 1
            flags = (int(sof) | int(sol) << 1 | int(eol) << 2 | int(eof) << 3 | (row & 1) << 4)
            low = pack(wm[row, cols] < hm.WEIGHT_HALF, 1)
            sat = pack(wsat[row, cols] == 0, 1)
            lines.append("B %x %0*x %0*x %02x %02x %0*x %0*x %x %x" % (
                flags, win_digits, hg_window, win_digits, lg_window, hg_flags, lg_flags,
                (ppc * WEIGHT_W + 3) // 4, pack(wm[row, cols], WEIGHT_W),
                ppc * OUT_W // 4, pack(out[row, cols], OUT_W), low, sat))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=40)
    parser.add_argument("--ppc", type=int, default=4)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    for index in range(args.frames):
        lines.extend(frame_lines(rng, index, args.ppc))
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("%d frames, %d beats in %s" % (args.frames, sum(1 for line in lines if line[0] == "B"), args.out))


if __name__ == "__main__":
    main()
