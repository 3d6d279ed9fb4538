#!/usr/bin/env python3
"""Frames of chroma-ring windows and the expected RGB beats of the demosaic chroma filter.

The expected values follow the chroma filter formulas of the demosaic design
specification (section Arithmetic). Only the reciprocal table and NORM come from
the stn_top model.
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_model as m  # noqa: E402

PIX_W = 12
DIFF_W = 15
DIFF_MAX = 16380                       # color differences in quarters of a DN
CHROMA_PW = PIX_W + 2 * DIFF_W
RGB_W = 3 * PIX_W
HALF = 4
CSW_N = 6
CNOISE_N = 17
CRANGE_N = 16

# context layout, LSB first: width, height, phase, CHROMA_EN, T, CSW, CNOISE, CRANGE
CFG_FIELDS = [("width", 14, 1), ("height", 13, 1), ("phase", 2, 1), ("chroma_en", 1, 1), ("t", 14, 1),
              ("csw", 8, CSW_N), ("cnoise", 12, CNOISE_N), ("crange", 8, CRANGE_N)]


def cfg_pack(cfg):
    value = 0
    lsb = 0
    for name, bits, count in CFG_FIELDS:
        items = cfg[name] if count > 1 else [cfg[name]]
        for item in items:
            value |= (int(item) & ((1 << bits) - 1)) << lsb
            lsb += bits
    return value, lsb


# ARITHMETIC

def interp(table, index, shift):
    table = np.asarray(table, dtype=np.int64)
    k = index >> 8
    f = index & 255
    return (256 * table[k] + (table[k + 1] - table[k]) * f + (1 << (shift - 1))) >> shift


def msb(x):
    return m.msb(x)


def weight_class(dy, dx):
    a, b = sorted((abs(dy) // 2, abs(dx) // 2))
    return b * (b + 1) // 2 + a


def mirror(index, size):
    index = np.where(index < 0, -index, index)
    return np.where(index > size - 1, 2 * (size - 1) - index, index)


def chroma_filter(green, cr, cb, cfg):
    """R, G, B planes of one frame"""
    height, width = green.shape
    green = green.astype(np.int64)
    cr = cr.astype(np.int64)
    cb = cb.astype(np.int64)
    if not cfg["chroma_en"]:
        return np.clip(green + ((cr + 2) >> 2), 0, 4095), green, np.clip(green + ((cb + 2) >> 2), 0, 4095)

    sigma = np.maximum(interp(cfg["cnoise"], green, 8), 16)
    e = msb(sigma)
    r = m.rcp(m.norm(sigma))
    crange = list(cfg["crange"]) + [0]
    rows = np.arange(height)[:, None]
    cols = np.arange(width)[None, :]
    sw = np.zeros_like(green)
    sr = np.zeros_like(green)
    sb = np.zeros_like(green)
    for dy in (-4, -2, 0, 2, 4):
        for dx in (-4, -2, 0, 2, 4):
            ty = mirror(rows + dy, height)
            tx = mirror(cols + dx, width)
            tcr = cr[ty, tx]
            tcb = cb[ty, tx]
            d = np.abs(tcr - cr) + np.abs(tcb - cb)
            v = (d * r + np.left_shift(1, e + 4)) >> (e + 5)
            wr = np.where(v >= 4096, 0, interp(crange, np.minimum(v, 4095), 4))
            w = cfg["csw"][weight_class(dy, dx)] * wr
            if dy == 0 and dx == 0:
                w = np.maximum(w, 1)
            sw += w
            sr += w * tcr
            sb += w * tcb
    q = m.rcp(m.norm(sw))
    ew = msb(sw)

    def normalize(total):
        mag = (np.abs(total) * q + np.left_shift(1, ew + 18)) >> (ew + 19)
        return np.sign(total) * np.minimum(4095, mag)

    red = np.clip(green + normalize(sr), 0, 4095)
    blue = np.clip(green + normalize(sb), 0, 4095)
    return red, green, blue


# STIMULUS

def random_cfg(rng, width, height):
    cfg = {"width": width, "height": height, "phase": int(rng.integers(4)), "t": int(rng.integers(1 << 14)),
           "chroma_en": int(rng.random() < 0.9)}
    style = int(rng.integers(6))
    if style == 0:
        # a smooth noise profile and a falling range curve
        base = rng.uniform(8, 200)
        slope = rng.uniform(0, 40)
        cfg["cnoise"] = [int(min(4095, base + slope * k)) for k in range(CNOISE_N)]
        width_k = rng.uniform(2, 16)
        cfg["crange"] = [int(round(255 * np.exp(-(k / width_k) ** 2))) for k in range(CRANGE_N)]
        spread = rng.uniform(0.5, 3)
        cfg["csw"] = [int(round(255 * np.exp(-(a * a + b * b) / (2 * spread * spread))))
                      for a, b in ((0, 0), (0, 1), (1, 1), (0, 2), (1, 2), (2, 2))]
    elif style == 1:
        cfg["cnoise"] = [int(v) for v in rng.integers(0, 4096, CNOISE_N)]
        cfg["crange"] = [int(v) for v in rng.integers(0, 256, CRANGE_N)]
        cfg["csw"] = [int(v) for v in rng.integers(0, 256, CSW_N)]
    elif style == 2:
        # sigmas below the floor of 1.0 DN
        cfg["cnoise"] = [int(v) for v in rng.integers(0, 20, CNOISE_N)]
        cfg["crange"] = sorted((int(v) for v in rng.integers(0, 256, CRANGE_N)), reverse=True)
        cfg["csw"] = [int(v) for v in rng.integers(0, 256, CSW_N)]
    elif style == 3:
        # zero weights: the center weight is forced to one
        cfg["cnoise"] = [int(v) for v in rng.integers(16, 300, CNOISE_N)]
        cfg["crange"] = [int(v) * int(rng.random() < 0.3) for v in rng.integers(0, 256, CRANGE_N)]
        cfg["csw"] = [int(v) * int(rng.random() < 0.5) for v in rng.integers(0, 256, CSW_N)]
        if rng.random() < 0.5:
            cfg["csw"][0] = 0
        if rng.random() < 0.3:
            cfg["crange"] = [0] * CRANGE_N
    elif style == 4:
        # full weights everywhere, the largest sums
        cfg["cnoise"] = [4095] * CNOISE_N if rng.random() < 0.5 else [int(v) for v in rng.integers(2000, 4096, CNOISE_N)]
        cfg["crange"] = [255] * CRANGE_N
        cfg["csw"] = [255] * CSW_N
    else:
        # narrow sigma, most taps beyond four sigma
        cfg["cnoise"] = [int(v) for v in rng.integers(16, 40, CNOISE_N)]
        cfg["crange"] = [int(v) for v in rng.integers(0, 256, CRANGE_N)]
        cfg["csw"] = [int(v) for v in rng.integers(0, 256, CSW_N)]
    return cfg


def random_planes(rng, height, width):
    shape = (height, width)
    top = DIFF_MAX
    kind = int(rng.integers(6))
    if kind == 0:
        green = rng.integers(0, 4096, shape)
        cr = rng.integers(-top, top + 1, shape)
        cb = rng.integers(-top, top + 1, shape)
    elif kind == 1:
        green = np.clip(rng.integers(0, 4096) + np.round(rng.standard_normal(shape) * rng.uniform(1, 200)), 0, 4095)
        level = rng.integers(-12000, 12001, 2)
        spread = rng.uniform(2, 600)
        cr = np.clip(level[0] + np.round(rng.standard_normal(shape) * spread), -top, top)
        cb = np.clip(level[1] + np.round(rng.standard_normal(shape) * spread), -top, top)
    elif kind == 2:
        # a chroma edge across the frame
        green = np.full(shape, int(rng.integers(0, 4096)))
        low = rng.integers(-top, top + 1, 2)
        high = rng.integers(-top, top + 1, 2)
        cr = np.full(shape, low[0])
        cb = np.full(shape, low[1])
        if rng.random() < 0.5:
            cut = int(rng.integers(1, width))
            cr[:, cut:] = high[0]
            cb[:, cut:] = high[1]
        else:
            cut = int(rng.integers(1, height))
            cr[cut:, :] = high[0]
            cb[cut:, :] = high[1]
        cr = np.clip(cr + rng.integers(-12, 13, shape), -top, top)
        cb = np.clip(cb + rng.integers(-12, 13, shape), -top, top)
    elif kind == 3:
        # extremes, saturating R and B both ways, and halves of a DN
        green = rng.choice([0, 4095, 2048], shape)
        cr = rng.choice([-16384, -top, -2, 0, 2, 6, top], shape)
        cb = rng.choice([-16384, -top, -2, 0, 2, 6, top], shape)
    elif kind == 4:
        # flat field with outliers
        green = np.full(shape, int(rng.integers(0, 4096)))
        cr = np.full(shape, int(rng.integers(-800, 801)))
        cb = np.full(shape, int(rng.integers(-800, 801)))
        spots = rng.random(shape) < 0.1
        cr = np.where(spots, rng.integers(-top, top + 1, shape), cr)
        cb = np.where(spots, rng.integers(-top, top + 1, shape), cb)
    else:
        green = rng.integers(0, 4096, shape)
        cr = np.where(rng.random(shape) < 0.5, -top, top)
        cb = np.where(rng.random(shape) < 0.5, -top, top)
    return green.astype(np.int64), cr.astype(np.int64), cb.astype(np.int64)


def entry(green, cr, cb):
    mask = (1 << DIFF_W) - 1
    return int(green) | ((int(cr) & mask) << PIX_W) | ((int(cb) & mask) << (PIX_W + DIFF_W))


def frame_lines(rng, index, ppc, fixed_width=0):
    width = 4 * int(rng.integers(4, 11))
    height = 2 * int(rng.integers(4, 7))
    if ppc == 2:
        pick = rng.random()
        if pick < 0.3:
            width = 16
        elif pick < 0.5:
            width = 68
    if fixed_width:
        width = fixed_width
    cfg = random_cfg(rng, width, height)
    green, cr, cb = random_planes(rng, height, width)
    red, _, blue = chroma_filter(green, cr, cb, cfg)
    value, bits = cfg_pack(cfg)
    lines = ["F %d %0*x" % (index % 2, (bits + 3) // 4, value)]
    beats = width // ppc
    win_bits = (2 * HALF + 1) * ppc * CHROMA_PW
    for row in range(height):
        flagged = int(rng.random() < 0.2)
        window_rows = [int(mirror(np.array(row + i - HALF), height)) for i in range(2 * HALF + 1)]
        for beat in range(beats):
            window = 0
            for i, source in enumerate(window_rows):
                for p in range(ppc):
                    x = beat * ppc + p
                    window |= entry(green[source, x], cr[source, x], cb[source, x]) << ((i * ppc + p) * CHROMA_PW)
            expected = 0
            for p in range(ppc):
                x = beat * ppc + p
                pixel = int(red[row, x]) | (int(green[row, x]) << PIX_W) | (int(blue[row, x]) << (2 * PIX_W))
                expected |= pixel << (p * RGB_W)
            sof = row == 0 and beat == 0
            sol = beat == 0
            eol = beat == beats - 1
            eof = eol and row == height - 1
            flags = int(sof) | (int(sol) << 1) | (int(eol) << 2) | (int(eof) << 3) | (flagged << 4)
            lines.append("B %x %0*x %0*x" % (flags, (win_bits + 3) // 4, window, (ppc * RGB_W + 3) // 4, expected))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=40)
    parser.add_argument("--ppc", type=int, default=4)
    parser.add_argument("--width", type=int, default=0, help="width of every frame (default: random)")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    for index in range(args.frames):
        lines.extend(frame_lines(rng, index, args.ppc, args.width))
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("%d frames, %d beats in %s" % (args.frames, sum(1 for line in lines if line[0] == "B"), args.out))


if __name__ == "__main__":
    main()
