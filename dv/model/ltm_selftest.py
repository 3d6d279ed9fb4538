#!/usr/bin/env python3
import math
import os
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ltm_scenes as scenes  # noqa: E402
import stn_ltm_float as lf  # noqa: E402
import stn_ltm_model as lm  # noqa: E402

FAILURES = []
CHECKS = []


def check(name, seen, expected):
    CHECKS.append(name)
    seen = np.asarray(seen)
    expected = np.asarray(expected)
    if seen.shape != expected.shape or not np.array_equal(seen, expected):
        FAILURES.append(name)
        print("FAIL %s: seen %s, expected %s" % (name, seen.tolist(), expected.tolist()))


def check_true(name, condition, text=""):
    CHECKS.append(name)
    if not condition:
        FAILURES.append(name)
        print("FAIL %s %s" % (name, text))


def random_cfg(rng, width, height):
    cfg = lm.default_cfg(width, height)
    cfg.update({"w00": int(rng.integers(0, 512)), "w01": int(rng.integers(0, 512)),
                "w10": int(rng.integers(0, 512)), "w11": int(rng.integers(0, 512)),
                "tone": [int(v) for v in rng.integers(-(1 << 17), 1 << 17, lm.TONE_N)]})
    for k in range(lm.LEVELS):
        cfg["detail%d" % k] = [int(v) for v in rng.integers(0, 1 << 16, lm.DETAIL_N)]
    return cfg


# TABLES

def table_cases():
    # half-up rounding of the exact value, decided in rationals where the float is close to a tie
    def nearest(value):
        low = math.floor(value)
        if abs(value - low - 0.5) < 1e-6:
            raise ValueError("table entry %.9f too near a tie for float" % value)
        return low + (value - low >= 0.5)

    log2 = [nearest(4096 * math.log2(1 + Fraction(i, 64))) for i in range(65)]
    exp2 = [nearest(32768 * 2 ** (i / 64)) for i in range(65)]
    check("LOG2 against its formula", lm.LOG2, log2)
    check("EXP2 against its formula", lm.EXP2, exp2)
    check("table ends", [lm.LOG2[0], lm.LOG2[64], lm.EXP2[0], lm.EXP2[64]], [0, 4096, 32768, 65536])
    check_true("LOG2 fits 13 bits", lm.LOG2.max() < 1 << 13)
    check_true("EXP2 fits 17 bits", lm.EXP2.max() < 1 << 17)


# LUMA AND LOG2

def scalar_log2(y):
    y = max(min(y, (1 << 24) - 1), 256)
    e = y.bit_length() - 1
    a = (y << (23 - e)) & 0x7FFFFF
    i, u = a >> 17, (a >> 6) & 0x7FF
    t0, t1 = int(lm.LOG2[i]), int(lm.LOG2[i + 1])
    return min(4096 * (e - 8) + t0 + (((t1 - t0) * u + 1024) >> 11), 65535)


def log2_cases():
    rng = np.random.default_rng(11)
    values = np.concatenate([np.arange(0, 5000), rng.integers(0, 1 << 24, 20000),
                             (1 << np.arange(8, 24)), (1 << np.arange(8, 24)) - 1,
                             [(1 << 24) - 1, (1 << 24) - 2, (1 << 24) - 512]])
    g0 = lm.log2_fixed(values)
    check("G0 against the scalar formula", g0, [scalar_log2(int(v)) for v in values])
    check("G0 below 256 is zero", lm.log2_fixed(np.array([0, 1, 255, 256])), [0, 0, 0, 0])
    check("G0 at powers of two", lm.log2_fixed(1 << np.arange(8, 24)), 4096 * np.arange(16))
    check("G0 saturates near 2^24", lm.log2_fixed(np.array([(1 << 24) - 1])), [65535])
    exact = 4096 * np.log2(np.maximum(values, 256) / 256.0)
    error = np.abs(g0 - exact)[values < (1 << 24) - 1024]
    # half an LSB from the table, half from the final rounding, 0.18 from the chords
    check_true("G0 within 1.25 LSB of exact log2", error.max() <= 1.25, "worst %.3f" % error.max())

    cfg = lm.default_cfg(2, 2)
    cfg.update({"w00": 1, "w01": 2, "w10": 4, "w11": 8})
    check("luma weights by position", lm.luma(np.array([[1000, 100], [10, 1]]), cfg), [[1248]])
    cfg.update({"w00": 511, "w01": 511, "w10": 511, "w11": 511})
    check("luma saturates", lm.luma(np.full((2, 2), 65535), cfg), [[(1 << 24) - 1]])
    check("default weights give the mean", lm.luma(np.array([[4, 8], [12, 16]]), lm.default_cfg()),
          [[2560]])


# REDUCE AND EXPAND, AGAINST A DIRECT SLOW FORM

def reflect(index, count):
    while index < 0 or index >= count:
        index = -index if index < 0 else 2 * (count - 1) - index
    return index


def slow_reduce(plane):
    rows, cols = len(plane), len(plane[0])
    weights = [1, 4, 6, 4, 1]
    out = []
    for r in range(0, rows, 2):
        line = []
        for c in range(0, cols, 2):
            total = 0
            for a in range(5):
                for b in range(5):
                    total += (weights[a] * weights[b]
                              * plane[reflect(r + a - 2, rows)][reflect(c + b - 2, cols)])
            line.append((total + 128) // 256)
        out.append(line)
    return out


def slow_expand(coarse, fine_rows, fine_cols):
    rows, cols = len(coarse), len(coarse[0])

    def taps(index, count):
        # even fine samples sit on a coarse one, odd ones halfway between two
        q = index // 2
        if index % 2 == 0:
            return [(reflect(q - 1, count), 1), (reflect(q, count), 6), (reflect(q + 1, count), 1)]
        return [(reflect(q, count), 4), (reflect(q + 1, count), 4)]

    out = []
    for y in range(fine_rows):
        line = []
        for x in range(fine_cols):
            total = 0
            for row, wy in taps(y, rows):
                for col, wx in taps(x, cols):
                    total += wy * wx * coarse[row][col]
            line.append((total + 32) // 64)
        out.append(line)
    return out


def pyramid_cases():
    rng = np.random.default_rng(12)
    for rows, cols in ((4, 4), (5, 5), (5, 7), (7, 4), (9, 13), (6, 11), (32, 33), (17, 12)):
        plane = rng.integers(0, 65536, (rows, cols))
        check("reduce %d x %d against the direct sum" % (rows, cols), lm.reduce(plane),
              slow_reduce(plane.tolist()))
        coarse = lm.reduce(plane)
        for signs in (1, -1):
            values = signs * rng.integers(0, 1 << 17, coarse.shape)
            check("expand %d x %d to %d x %d, %s" % (coarse.shape[0], coarse.shape[1], rows, cols,
                                                      "positive" if signs > 0 else "negative"),
                  lm.expand(values, (rows, cols)), slow_expand(values.tolist(), rows, cols))
    # a single sample at a corner, read back through the mirrors
    plane = np.zeros((5, 7), dtype=np.int64)
    plane[0, 0] = 256
    check("reduce corner sample", lm.reduce(plane)[0, 0], 36)
    plane[:] = 0
    plane[1, 1] = 256
    # rows -1 and 1 both read row 1: weight (4 + 4)^2
    check("reduce mirrored row and column", lm.reduce(plane)[0, 0], 64)
    plane[:] = 0
    plane[4, 6] = 256
    check("reduce last sample of odd sizes", lm.reduce(plane)[2, 3], 36)
    check("odd sizes give ceil(n/2)", lm.reduce(np.zeros((9, 13))).shape, (5, 7))
    coarse = np.zeros((3, 4), dtype=np.int64)
    coarse[2, 3] = 64
    fine = lm.expand(coarse, (6, 8))
    # fine 5 reads coarse 2 and mirrored 3 -> 1: weight 4 each way, so 16 of 64
    check("expand mirrored at the even end", [fine[5, 7], fine[4, 6], fine[5, 6]], [16, 36, 24])
    rng = np.random.default_rng(13)
    coarse = rng.integers(-70000, 70000, (9, 10))
    for c in (1, -1, 4096, -16384, 12345):
        check("expand of C + %d is expand(C) + %d" % (c, c), lm.expand(coarse + c, (17, 20)),
              lm.expand(coarse, (17, 20)) + c)


# CURVES

def curve_cases():
    x = np.arange(0, 65536)
    check("identity remap F(x) = x", lm.detail_remap(x, lm.identity_detail()), x)
    check("identity remap keeps the sign", lm.detail_remap(-x, lm.identity_detail()), -x)
    knots = [100 * j for j in range(16)] + [1600]
    beyond = np.array([4096, 5120, 8192, 65535])
    # last segment 1500 -> 1600 over 1024 continues: F(x) = 1500 + ((100 (x - 15360) + 512) >> 10)
    check("remap continues its last segment", lm.detail_remap(beyond, knots),
          [1500 + ((100 * (v - 15360) + 512) >> 10) for v in beyond])
    flat = [1024 * j for j in range(16)] + [15360]
    check("flat last segment saturates", lm.detail_remap(np.array([15360, 20000, 65535]), flat),
          [15360, 15360, 15360])
    falling = [60000] * 16 + [0]
    check("remap clamps at zero", lm.detail_remap(np.array([16384, 30000]), falling), [0, 0])
    rising = [65535 * j // 15 for j in range(16)] + [65535]
    rising[15], rising[16] = 65000, 65535
    check("remap clamps at 65535", lm.detail_remap(np.array([-40000, 40000]), rising),
          [-65535, 65535])
    check("remap interpolates with rounding",
          lm.detail_remap(np.array([512, -512, 1536]), [0, 1000, 1001] + [0] * 14),
          [500, -500, 1001])

    g3 = np.arange(0, 65536)
    for c in (0, -16384, 16384, -123):
        check("T(x) = x + %d exactly" % c, lm.tone(g3, lm.tone_line(1.0, c / 4096.0)), g3 + c)
    knots = [0] * 32 + [131071]
    check("tone knot 32 ends the last segment", lm.tone(np.array([63488, 64512, 65535]), knots),
          [0, (131071 * 1024 + 1024) >> 11, (131071 * 2047 + 1024) >> 11])
    knots = [-(1 << 17)] + [(1 << 17) - 1] * 32
    check("tone between signed knots", lm.tone(np.array([0, 1024, 2048]), knots),
          [-(1 << 17), (-(1 << 17) * 2048 + ((1 << 18) - 1) * 1024 + 1024) >> 11, (1 << 17) - 1])


# IDENTITY PROPERTY

def identity_cases():
    rng = np.random.default_rng(14)
    shapes = ((64, 64), (66, 68), (90, 132), (128, 200), (98, 76))
    for trial, (height, width) in enumerate(shapes):
        image = rng.integers(0, 65536, (height, width))
        if trial % 2:
            image = scenes.hdr_texture(height, width, seed="identity %d" % trial)
        for c in (-16384, 0, 777, -4095):
            cfg = lm.identity_cfg(width, height, c / 4096.0)
            cfg.update({"w00": int(rng.integers(0, 300)), "w01": int(rng.integers(0, 300)),
                        "w10": int(rng.integers(0, 300)), "w11": int(rng.integers(0, 300))})
            pad = np.full(height, width)
            if trial == 2:
                pad[7] = width // 2
            res = lm.process_frame(image, cfg, pad)
            check("G'0 = G0 %+d on %d x %d" % (c, width, height), res.collapsed[0],
                  res.levels[0] + c)
        cfg = lm.identity_cfg(width, height)
        res = lm.process_frame(image, cfg)
        check("identity output on %d x %d" % (width, height), res.out,
              np.minimum((image + 8) >> 4, 4095))
    ramp = scenes.ramp16()
    outputs, stats = lm.run([ramp], [lm.identity_cfg(256, 256)])
    check("identity output on the full ramp", outputs[0], np.minimum((ramp + 8) >> 4, 4095))
    check("ramp clamps codes 65528 and up", stats[0]["clamped"], 8)


# GAIN

def gain_cases():
    mant, shift = lm.exp2_mantissa(np.array([0, -16384, 4096, -32768, 28672, 64, 32]))
    check("M at whole stops", mant[:5], [32768] * 5)
    check("shift from n", shift[:5], [15, 19, 14, 23, 8])
    # f = 64 is knot 1; f = 32 is half of knot 0 to 1
    check("M on and between knots", mant[5:], [lm.EXP2[1], 32768 + ((int(lm.EXP2[1]) - 32768) * 32 + 32 >> 6)])

    cfg = {"gain_min": -4096, "gain_max": 8192}
    g, limited = lm.gain_limit(np.array([-9000, -4096, 0, 8192, 9000]), cfg)
    check("limits both ways", g, [-4096, -4096, 0, 8192, 8192])
    check("limited quads", limited, [True, False, False, False, True])
    cfg = {"gain_min": 4096, "gain_max": -4096}
    g, limited = lm.gain_limit(np.array([-9000, -4096, 0, 5000]), cfg)
    check("GAIN_MIN above GAIN_MAX gives GAIN_MAX", g, [-4096] * 4)
    check("limited unless d is GAIN_MAX", limited, [True, False, True, True])

    # whole-frame: a flat frame with T pushing g to the limits
    height, width = 64, 64
    image = np.full((height, width), 4096)
    image[:, 32:] = 64
    cfg = lm.identity_cfg(width, height, 2.0)
    cfg.update({"gain_min": -8192, "gain_max": 4096})
    res = lm.process_frame(image, cfg)
    check("gain held at GAIN_MAX", np.unique(res.g), [4096])
    check("every quad counted as limited", res.stats["limited"], (height // 2) * (width // 2))
    check("output at one stop", np.unique(res.out[:, 40:]), [128])
    check("clamped pixels", res.stats["clamped"], height * 32)
    check("clamped output", np.unique(res.out[:, :32]), [4095])
    cfg.update({"gain_min": 8192, "gain_max": -8192})
    res = lm.process_frame(image, cfg)
    check("inverted limits: GAIN_MAX everywhere", np.unique(res.g), [-8192])
    check("inverted limits: every quad limited", res.stats["limited"], (height // 2) * (width // 2))
    check("inverted limits output", [int(res.out[0, 0]), int(res.out[0, 40])], [1024, 16])

    # gain range ends: -8 stops (s = 23) and +8 stops less an LSB (s = 8, M near 2)
    p = np.array([[65535, 1], [65535, 300]])
    out, clamped = lm.apply_gain(p, np.array([[-32768]]))
    check("gain of -8 stops", out, (p * 32768 + (1 << 22)) >> 23)
    out, clamped = lm.apply_gain(p, np.array([[32767]]))
    mant = int(lm.exp2_mantissa(np.array([32767]))[0][0])
    check("gain of 8 stops less an LSB", [int(out[0, 1]), int(out[1, 1]), int(clamped.sum())],
          [(mant + 128) >> 8, 4095, 3])


# PADDED QUADS AND STATISTICS

def padding_cases():
    height, width = 64, 64
    rng = np.random.default_rng(15)
    image = rng.integers(1000, 60000, (height, width))
    cfg = lm.identity_cfg(width, height)
    pad = np.full(height, width)
    pad[9] = 40                      # quad row 4 from quad 20
    pad[10] = 8                      # quad row 5 from quad 4
    pad[1] = 16                      # quad row 0 keeps its own
    pad[3] = 0                       # quad row 1 takes quad row 0
    padded = image.copy()
    for y in range(height):
        padded[y, pad[y]:] = 0
    res = lm.process_frame(padded, cfg, pad)
    own = lm.log2_fixed(lm.luma(padded, cfg))
    check("padded quads", [res.padded[4, 19], res.padded[4, 20], res.padded[5, 3], res.padded[5, 4],
                           res.padded[0, 8], res.padded[0, 7]], [False, True, False, True, True, False])
    check("quad row 0 keeps its own G0", res.levels[0][0], own[0])
    check("quad row 1 takes quad row 0", res.levels[0][1], own[0])
    check("padded quads take the quad above", res.levels[0][4, 20:], own[3, 20:])
    check("padding chains down", res.levels[0][5, 20:], own[3, 20:])
    check("quads of row 5 left of quad 20 take row 4's own", res.levels[0][5, 4:20], own[4, 4:20])
    check("good quads keep their own", res.levels[0][6:], own[6:])
    check("padded pixels still take the gain", res.out[10, 8:], np.zeros(width - 8, dtype=np.int64))

    # statistics on a frame of known G3
    image = np.full((96, 80), 1 << 10)
    res = lm.process_frame(image, lm.identity_cfg(80, 96))
    hist = [0] * 32
    hist[20] = 5 * 6
    check("histogram of a flat 10-stop base", res.stats["histogram"], hist)
    check("histogram size", sum(res.stats["histogram"]), 5 * 6)
    image = np.zeros((80, 96), dtype=np.int64)
    image[:, 48:] = 65535
    res = lm.process_frame(image, lm.identity_cfg(96, 80))
    check_true("histogram spans 0 and 15.5 stops", res.stats["histogram"][0] > 0
               and res.stats["histogram"][31] > 0)
    check("histogram matches the base", res.stats["histogram"],
          np.bincount((res.levels[3] >> 11).reshape(-1), minlength=32))
    check("histogram sums to ceil(W/16) ceil(H/16)", sum(res.stats["histogram"]), 6 * 5)
    flags = np.zeros(80, dtype=bool)
    flags[[3, 4, 79]] = True
    res = lm.process_frame(image, lm.identity_cfg(96, 80), flags=flags)
    check("flagged rows", res.stats["flagged"], 3)


# PORTS-LEVEL MODEL

def rows_of(image):
    return [row for row in image]


def ports_cases():
    height, width = 64, 64
    rng = np.random.default_rng(16)
    cfg = lm.identity_cfg(width, height)
    good = rng.integers(0, 65536, (height, width))

    short = rows_of(good)
    short[20] = good[20, :24]
    outputs, stats = lm.run([short, good], [cfg, None])
    padded = good.copy()
    padded[20, 24:] = 0
    pad = np.full(height, width)
    pad[20] = 24
    direct = lm.process_frame(padded, cfg, pad, np.arange(height) == 20)
    check("short line output", outputs[0], direct.out)
    check("short line status", [stats[0]["status"], stats[0]["flagged"], stats[0]["pad_start"][20]],
          [1 << lm.ERR_SHORT_LINE, 1, 24])
    check("frame after a short line is clean", [stats[1]["status"], stats[1]["flagged"]], [0, 0])

    long = rows_of(good)
    long[5] = np.concatenate([good[5], [7] * 8])
    outputs, stats = lm.run([long, good], [cfg, None])
    check("long line drops its tail", outputs[0], lm.process_frame(good, cfg).out)
    check("long line status", [stats[0]["status"], stats[0]["flagged"], max(stats[0]["pad_start"])],
          [1 << lm.ERR_LONG_LINE, 1, width])

    cut = rows_of(good)[:30]
    cut[29] = good[29, :32]
    outputs, stats = lm.run([{"rows": cut, "row_open": True}, good], [cfg, None])
    padded = good.copy()
    padded[29, 32:] = 0
    padded[30:] = 0
    pad = np.full(height, width)
    pad[29] = 32
    pad[30:] = 0
    check("early start of frame output", outputs[0],
          lm.process_frame(padded, cfg, pad, np.arange(height) >= 29).out)
    check("early start of frame status", [stats[0]["status"], stats[0]["flagged"]],
          [1 << lm.ERR_EARLY_SOF, 35])
    check("frame after an early start", outputs[1], lm.process_frame(good, cfg).out)

    outputs, stats = lm.run([good, {"rows": good, "sof": False}], [cfg, None])
    check("missing start of frame", [stats[1]["status"], stats[1]["flagged"]],
          [1 << lm.ERR_MISSING_SOF, height])
    check("missing start of frame output", outputs[1], outputs[0])

    model, started = lm.run_model([good, good, good], [dict(cfg, width=62), dict(cfg, height=30), cfg])
    check("illegal geometry drops the frame", [started[0], started[1], started[2]], [None, None, 0])
    check("illegal geometry error bit", model.regs.err_status, 1 << lm.ERR_CONFIG)
    check("frame count after two illegal frames", model.regs.frame_count, 1)
    for name, field in (("width 4100", {"width": 4100}), ("height odd", {"height": 65}),
                        ("width 60", {"width": 60}), ("height 62", {"height": 62})):
        check_true("illegal %s" % name, not lm.geometry_legal(dict(cfg, **field)))
    check_true("legal 4096 x 4096", lm.geometry_legal(dict(cfg, width=4096, height=4096)))

    # contexts: a frame runs on the registers of its start
    other = lm.identity_cfg(width, height, -3.0)
    outputs, stats = lm.run([good, good], [cfg, [(lm.REG_TONE_BASE + 4 * k, v & 0x3FFFF)
                                                 for k, v in enumerate(other["tone"])]])
    check("second frame takes its new tone curve", outputs[1], np.minimum((good + 4) >> 3, 4095))
    check("first frame keeps its own", outputs[0], np.minimum((good + 8) >> 4, 4095))

    # a reset cuts a frame: only rows r with input row r + 61 in can have left
    tall = rng.integers(0, 65536, (128, width))
    model, _ = lm.run_model([], [], None)
    for addr, data in lm.cfg_to_writes(lm.identity_cfg(width, 128)):
        model.write(addr, data)
    for pixels, tuser, tlast in lm.frame_beats(rows_of(tall)[:100], model.ppc):
        model.beat(pixels, tuser, tlast)
    model.reset()
    beats = [item for item in model.expect if isinstance(item, tuple)]
    check("rows out before a reset", [len(beats), model.expect[-1]], [39 * width // 4, "X"])
    check("last row before a reset", (beats[-1][0] >> 36) & 0xFFF, min((int(tall[38, -1]) + 8) >> 4, 4095))

    # registers
    regs = lm.LtmRegisters()
    check("reset values", [regs.read(a) for a in (lm.REG_ID, lm.REG_LUMA_TOP, lm.REG_LUMA_BOTTOM,
                                                  lm.REG_GAIN_LIMIT, lm.REG_GEOMETRY)],
          [0x534E4C01, 0x00400040, 0x00400040, 0x7FFF8000, 0])
    check("reset context", [regs.snapshot()[k] for k in ("gain_min", "gain_max", "w00")],
          [-32768, 32767, 64])
    regs.write(lm.REG_TONE_BASE + 8, 0x3FFFF)
    regs.write(lm.REG_TONE_BASE + 12, 0xFFFFFFFF)
    regs.write(lm.REG_DETAIL_BASE[2] + 64, 0xFFFFFFFF)
    regs.write(lm.REG_LUMA_TOP, 0xFFFFFFFF, strobe=0x4)
    regs.write(lm.REG_ID, 0)
    snap = regs.snapshot()
    check("tone knots are signed 18 bits", snap["tone"][2:4], [-1, -1])
    check("detail knots are 16 bits", snap["detail2"][16], 0xFFFF)
    check("strobes and field masks", regs.read(lm.REG_LUMA_TOP), 0x00FF0040)
    check("ID is read-only", regs.read(lm.REG_ID), 0x534E4C01)
    check_true("unmapped address", not regs.mapped(0x004) and not regs.mapped(0x184)
               and regs.mapped(0x0FC) and regs.mapped(0x340))

    # interrupts and latched statistics
    flat = np.full((height, width), 1 << 12)
    model, _ = lm.run_model([flat], [cfg])
    regs = model.regs
    check("frame done and its counts", [regs.irq_status, regs.frame_count,
                                        regs.read(lm.REG_HIST_BASE + 4 * 24)], [1, 1, 16])
    check("irq lines gated by enable", regs.irq_lines(), (0, 0))
    regs.write(lm.REG_IRQ_ENABLE, 3)
    check("irq frame done", regs.irq_lines(), (1, 0))
    regs.write(lm.REG_IRQ_STATUS, 1)
    check("W1C", regs.irq_status, 0)
    regs.error(lm.ERR_SHORT_LINE)
    check("error interrupt", regs.irq_lines(), (0, 1))
    check("error bit", regs.read(lm.REG_ERR_STATUS), 1)
    regs.write(lm.REG_ERR_STATUS, 0xFFFFFFFF)
    check("ERR_STATUS W1C", regs.read(lm.REG_ERR_STATUS), 0)


# FLOAT MODEL

def float_cases():
    image, cfg = scenes.accuracy_scene()
    bits = lm.process_frame(image, cfg)
    exact = lf.process_frame(image, cfg)
    mae, worst = scenes.accuracy_error(bits.out, exact["out"])
    check_true("accuracy scene within MAE 0.5 and max 2 DN", mae <= 0.5 and worst <= 2.0,
               "MAE %.3f, max %.3f" % (mae, worst))
    check_true("float G0 within 1.25 LSB", np.abs(bits.levels[0] / 4096.0 - exact["g0"]).max()
               <= 1.25 / 4096)
    height, width = image.shape
    ident = lf.process_frame(image, lm.identity_cfg(width, height))["out"]
    check_true("float identity is p / 16", np.allclose(ident, np.minimum(image / 16.0, 4095)))
    pad = np.full(height, width)
    pad[11] = 100
    padded = image.copy()
    padded[11, 100:] = 0
    mae, worst = scenes.accuracy_error(lm.process_frame(padded, cfg, pad).out,
                                       lf.process_frame(padded, cfg, pad)["out"])
    check_true("float padded rows", mae <= 0.5 and worst <= 2.0, "MAE %.3f, max %.3f" % (mae, worst))
    small = scenes.hdr_texture(66, 68, seed="odd levels")
    cfg = scenes.accuracy_cfg(68, 66)
    mae, worst = scenes.accuracy_error(lm.process_frame(small, cfg).out,
                                       lf.process_frame(small, cfg)["out"])
    check_true("float on odd level sizes", mae <= 0.5 and worst <= 2.0,
               "MAE %.3f, max %.3f" % (mae, worst))


def main():
    table_cases()
    log2_cases()
    pyramid_cases()
    curve_cases()
    identity_cases()
    gain_cases()
    padding_cases()
    ports_cases()
    float_cases()
    print("ltm_selftest: %d passed, %d failed" % (len(CHECKS) - len(FAILURES), len(FAILURES)))
    sys.exit(1 if FAILURES else 0)


if __name__ == "__main__":
    main()
