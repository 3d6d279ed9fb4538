#!/usr/bin/env python3
import argparse
import collections
import sys

import numpy as np

# FORMATS
PIX_W = 12
PIX_MAX = 4095
G8_W = 15
G8_MAX = 8 * PIX_MAX
DIFF_W = 15
WIDTH_W = 14
HEIGHT_W = 13
GRAD_W = 14
CSW_BITS = 6 * 8
CNOISE_BITS = 17 * 12
CRANGE_BITS = 16 * 8

# FRAME CONTEXT LAYOUT
CFG_WIDTH_LSB = 0
CFG_HEIGHT_LSB = CFG_WIDTH_LSB + WIDTH_W
CFG_PHASE_LSB = CFG_HEIGHT_LSB + HEIGHT_W
CFG_CHROMA_EN = CFG_PHASE_LSB + 2
CFG_T_LSB = CFG_CHROMA_EN + 1
CFG_CSW_LSB = CFG_T_LSB + GRAD_W
CFG_CNOISE_LSB = CFG_CSW_LSB + CSW_BITS
CFG_CRANGE_LSB = CFG_CNOISE_LSB + CNOISE_BITS
CFG_W = CFG_CRANGE_LSB + CRANGE_BITS

# SITE COLORS: (y % 2, x % 2) of R and of B for each phase
R_AT = {0: (0, 0), 1: (0, 1), 2: (1, 0), 3: (1, 1)}
B_AT = {0: (1, 1), 1: (1, 0), 2: (0, 1), 3: (0, 0)}


def color(phase, y, x):
    at = (y % 2, x % 2)
    if at == R_AT[phase]:
        return "R"
    if at == B_AT[phase]:
        return "B"
    return "G"


def mirror(u, size):
    if u < 0:
        return -u
    if u > size - 1:
        return 2 * (size - 1) - u
    return u


def round_eighths(green8):
    return (green8 + 4) >> 3


# GREEN
def green_row(raw, odd, phase, threshold, counts=None):
    """raw: 5 rows (y-2..y+2) of W pixels, already mirrored by rows; returns G8"""
    width = len(raw[0])
    out, horizontal, vertical = [], [], []
    for x in range(width):
        def pix(dy, dx):
            return int(raw[2 + dy][mirror(x + dx, width)])

        center = pix(0, 0)
        if color(phase, odd, x) == "G":
            out.append(8 * center)
            horizontal.append(0)
            vertical.append(0)
            continue
        lap_h = 2 * center - pix(0, -2) - pix(0, 2)
        grad_h = abs(pix(0, -1) - pix(0, 1)) + abs(lap_h)
        est_h = 2 * (pix(0, -1) + pix(0, 1)) + lap_h
        lap_v = 2 * center - pix(-2, 0) - pix(2, 0)
        grad_v = abs(pix(-1, 0) - pix(1, 0)) + abs(lap_v)
        est_v = 2 * (pix(-1, 0) + pix(1, 0)) + lap_v
        take_h = grad_h + threshold < grad_v
        take_v = grad_v + threshold < grad_h
        if take_h:
            total = 2 * est_h
        elif take_v:
            total = 2 * est_v
        else:
            total = est_h + est_v
        if counts is not None:
            counts["green " + ("horizontal" if take_h else "vertical" if take_v else "mean")] += 1
            if total < 0 or total > G8_MAX:
                counts["green clamped " + ("low" if total < 0 else "high")] += 1
            if G8_MAX < total < 1 << G8_W:
                counts["green clamped, 15 bits"] += 1
        out.append(min(max(total, 0), G8_MAX))
        horizontal.append(int(take_h))
        vertical.append(int(take_v))
    return out, horizontal, vertical


# RED AND BLUE
def rb_row(raw, green8, odd, phase, threshold, counts):
    """raw, green8: 3 rows (y-1..y+1) of W pixels; returns (G, Cr, Cb) per pixel, Cr and Cb in quarters"""
    width = len(raw[0])
    out = []
    for x in range(width):
        def pix(dy, dx):
            return int(raw[1 + dy][mirror(x + dx, width)])

        def grn8(dy, dx):
            return int(green8[1 + dy][mirror(x + dx, width)])

        def grn(dy, dx):
            return round_eighths(grn8(dy, dx))

        def diff(dy, dx):
            return 8 * pix(dy, dx) - grn8(dy, dx)

        def pair(first, second):
            # a pair whose differences disagree by more than 512 DN takes the side nearer in G
            if abs(diff(*first) - diff(*second)) <= 4096:
                return diff(*first) + diff(*second), False
            near_first = abs(grn(*first) - grn(0, 0))
            near_second = abs(grn(*second) - grn(0, 0))
            if near_first < near_second:
                counts["rb split first"] += 1
                return 2 * diff(*first), True
            if near_second < near_first:
                counts["rb split second"] += 1
                return 2 * diff(*second), True
            counts["rb split mean"] += 1
            return diff(*first) + diff(*second), True

        def limit(value, split, positions):
            if not split:
                return value
            samples = [pix(*p) for p in positions]
            low = (8 * min(samples) + 1 - grn8(0, 0)) >> 1
            high = (8 * max(samples) + 1 - grn8(0, 0)) >> 1
            if value < low:
                counts["rb limited low"] += 1
            if value > high:
                counts["rb limited high"] += 1
            return min(max(value, low), high)

        site = color(phase, odd, x)
        if site == "G":
            total, split = pair((0, -1), (0, 1))
            along_row = limit((total + 2) >> 2, split, [(0, -1), (0, 1)])
            total, split = pair((-1, 0), (1, 0))
            along_col = limit((total + 2) >> 2, split, [(-1, 0), (1, 0)])
            if color(phase, odd, x + 1) == "R":
                red, blue = along_row, along_col
            else:
                red, blue = along_col, along_row
        else:
            grad_1 = abs(pix(-1, -1) - pix(1, 1)) + abs(2 * grn(0, 0) - grn(-1, -1) - grn(1, 1))
            grad_2 = abs(pix(-1, 1) - pix(1, -1)) + abs(2 * grn(0, 0) - grn(-1, 1) - grn(1, -1))
            sum_1, split_1 = pair((-1, -1), (1, 1))
            sum_2, split_2 = pair((-1, 1), (1, -1))
            if grad_1 + threshold < grad_2:
                other, split = (sum_1 + 2) >> 2, split_1
                counts["rb diagonal 1"] += 1
            elif grad_2 + threshold < grad_1:
                other, split = (sum_2 + 2) >> 2, split_2
                counts["rb diagonal 2"] += 1
            else:
                other, split = (sum_1 + sum_2 + 4) >> 3, split_1 or split_2
                counts["rb diagonal mean"] += 1
            other = limit(other, split, [(-1, -1), (1, 1), (-1, 1), (1, -1)])
            own = (diff(0, 0) + 1) >> 1
            if site == "R":
                red, blue = own, other
            else:
                red, blue = other, own
            if grn8(0, 0) % 8 == 4:
                counts["rb rounding tie"] += 1
        counts["rb site " + site] += 1
        out.append((grn(0, 0), red, blue))
    return out


# STIMULUS
def pixel_rows(rng, rows, width):
    """rows x width raw pixels of one of several kinds"""
    kind = int(rng.integers(8))
    if kind == 0:
        return rng.integers(0, PIX_MAX + 1, (rows, width))
    if kind == 1:
        # extremes reach the clamp at both ends
        return rng.choice([0, PIX_MAX], (rows, width))
    if kind == 2:
        level = int(rng.integers(0, PIX_MAX + 1))
        return np.clip(level + rng.integers(-30, 31, (rows, width)), 0, PIX_MAX)
    if kind == 3:
        # vertical edge
        low, high = sorted(int(v) for v in rng.integers(0, PIX_MAX + 1, 2))
        block = np.full((rows, width), low)
        block[:, int(rng.integers(0, width)):] = high
        return block
    if kind == 4:
        # horizontal edge
        low, high = sorted(int(v) for v in rng.integers(0, PIX_MAX + 1, 2))
        block = np.full((rows, width), low)
        block[int(rng.integers(1, rows)):, :] = high
        return block
    if kind == 5:
        # stripes of one or two pixels in either direction
        period = int(rng.integers(1, 3))
        stripes = (np.arange(width) // period) % 2 if rng.random() < 0.5 else (np.arange(rows) // period)[:, None] % 2
        return np.broadcast_to(stripes * PIX_MAX, (rows, width)).copy()
    if kind == 6:
        # a mosaicked color scene: smooth planes with a color per site
        y = np.arange(rows)[:, None]
        x = np.arange(width)[None, :]
        base = rng.uniform(200, 3800) + rng.uniform(-40, 40) * x + rng.uniform(-80, 80) * y
        gain = rng.uniform(0.3, 1.7, 4)
        site = (y % 2) * 2 + (x % 2)
        return np.clip(np.round(base * gain[site]), 0, PIX_MAX).astype(np.int64)
    return np.where(rng.random((rows, width)) < 0.1, PIX_MAX, rng.integers(0, 64, (rows, width)))


def pick_width(rng, ppc):
    choice = rng.random()
    if choice < 0.3:
        width = 16
    elif choice < 0.4:
        width = 20
    elif choice < 0.95:
        width = 4 * int(rng.integers(4, 25))
    else:
        width = 4 * int(rng.integers(25, 65))
    return width - width % ppc


def pick_threshold(rng):
    choice = rng.random()
    if choice < 0.35:
        return 0
    if choice < 0.7:
        return int(rng.integers(1, 64))
    if choice < 0.9:
        return int(rng.integers(64, 4096))
    return int(rng.choice([(1 << GRAD_W) - 1, int(rng.integers(4096, 1 << GRAD_W))]))


def context_bits(rng, phase, threshold):
    # the fields that the units do not read are random
    value = 0
    for lsb in range(0, CFG_W, 32):
        value |= int(rng.integers(0, 1 << 32)) << lsb
    value &= (1 << CFG_W) - 1
    field_mask = ((1 << 2) - 1) << CFG_PHASE_LSB | ((1 << GRAD_W) - 1) << CFG_T_LSB
    value &= ~field_mask
    return value | phase << CFG_PHASE_LSB | threshold << CFG_T_LSB


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << bits) - 1)) << (bits * index)
    return word


def hex_of(value, bits):
    return "%0*x" % ((bits + 3) // 4, value)


def threshold_class(threshold):
    if threshold == 0:
        return "zero"
    return "small" if threshold < 64 else "large"


# Each row is a stream of window beats as the ring delivers them, already
# mirrored by rows, with the expected output beats. Lines of the file:
#   C <regs_cfg>                          both frame contexts, applied while the unit is idle
#   R <ctx> <odd> <sof> <eof> <flag> <n>  a row of n beats follows
#   B <window> <output> <stat_h> <stat_v> one beat, hexadecimal
def generate(unit, seed, rows, ppc, counts):
    rng = np.random.default_rng(seed)
    half = 2 if unit == "green" else 1
    pw = PIX_W if unit == "green" else PIX_W + G8_W
    out_pw = PIX_W + G8_W if unit == "green" else PIX_W + 2 * DIFF_W
    window_bits = (2 * half + 1) * ppc * pw
    lines = []
    contexts = None
    for index in range(rows):
        if contexts is None or rng.random() < 0.15:
            # the phases run through all four in turn in slot 0
            contexts = [(index % 4, pick_threshold(rng)), (int(rng.integers(4)), pick_threshold(rng))]
            word = context_bits(rng, *contexts[0]) | context_bits(rng, *contexts[1]) << CFG_W
            lines.append("C " + hex_of(word, 2 * CFG_W))
        slot = int(rng.integers(2))
        phase, threshold = contexts[slot]
        width = pick_width(rng, ppc)
        odd = int(rng.integers(2))
        sof = int(rng.random() < 0.2)
        eof = int(rng.random() < 0.2)
        flag = int(rng.random() < 0.3)
        beats = width // ppc
        counts["phase %d, %s row" % (phase, "odd" if odd else "even")] += 1
        counts["threshold " + threshold_class(threshold)] += 1
        counts["width 16" if width == 16 else "width over 16"] += 1
        counts["context %d" % slot] += 1
        lines.append("R %d %d %d %d %d %d" % (slot, odd, sof, eof, flag, beats))

        if unit == "green":
            raw = pixel_rows(rng, 5, width)
            green, take_h, take_v = green_row(raw, odd, phase, threshold, counts)
            window = raw
            output = [(r, g) for r, g in zip(raw[2], green)]
        else:
            if rng.random() < 0.5:
                # a green plane from the green formulas of a raw patch of seven rows
                patch = pixel_rows(rng, 7, width)
                green = [green_row(patch[k:k + 5], (odd + k + 1) % 2, phase, threshold)[0] for k in range(3)]
                raw = patch[2:5]
            else:
                # any green in eighths, up to the ceiling of the green unit
                raw = pixel_rows(rng, 3, width)
                green = np.clip(8 * pixel_rows(rng, 3, width) + rng.integers(-7, 8, (3, width)), 0, G8_MAX)
            green = np.array(green)
            window = raw | (green << PIX_W)
            output = rb_row(raw, green, odd, phase, threshold, counts)
            take_h = take_v = [0] * width

        for beat in range(beats):
            columns = slice(beat * ppc, (beat + 1) * ppc)
            win = pack(np.concatenate([window[row][columns] for row in range(2 * half + 1)]), pw)
            if unit == "green":
                out = pack([r | g << PIX_W for r, g in output[columns]], out_pw)
            else:
                mask = (1 << DIFF_W) - 1
                out = pack([g | (cr & mask) << PIX_W | (cb & mask) << (PIX_W + DIFF_W)
                            for g, cr, cb in output[columns]], out_pw)
            lines.append("B %s %s %s %s" % (hex_of(win, window_bits), hex_of(out, ppc * out_pw),
                                            hex_of(pack(take_h[columns], 1), ppc),
                                            hex_of(pack(take_v[columns], 1), ppc)))
    return lines


def required_bins(unit):
    bins = ["phase %d, %s row" % (phase, parity) for phase in range(4) for parity in ("even", "odd")]
    bins += ["threshold zero", "threshold small", "threshold large", "width 16", "width over 16",
             "context 0", "context 1"]
    if unit == "green":
        bins += ["green horizontal", "green vertical", "green mean", "green clamped low", "green clamped high",
                 "green clamped, 15 bits"]
    else:
        bins += ["rb site R", "rb site B", "rb site G", "rb diagonal 1", "rb diagonal 2", "rb diagonal mean",
                 "rb rounding tie", "rb split first", "rb split second", "rb split mean", "rb limited low",
                 "rb limited high"]
    return bins


def main():
    parser = argparse.ArgumentParser(description="Row vectors of the demosaic green and red-blue units")
    parser.add_argument("unit", choices=["green", "rb"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rows", type=int, default=300)
    parser.add_argument("--ppc", type=int, default=4, choices=[2, 4])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    counts = collections.Counter()
    lines = generate(args.unit, args.seed, args.rows, args.ppc, counts)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for name in sorted(counts):
        print("%-24s %d" % (name, counts[name]))
    # a stimulus that misses a case fails here rather than passing unseen
    missing = [name for name in required_bins(args.unit) if counts[name] == 0]
    if missing:
        print("not covered: " + ", ".join(missing))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
