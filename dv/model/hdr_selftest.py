#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_hdr_float as hf  # noqa: E402
import stn_hdr_model as hm  # noqa: E402
import stn_model as m  # noqa: E402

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


def config(width=16, height=8, **fields):
    cfg = hm.default_cfg()
    cfg.update({"width": width, "height": height, "sat_lut": [1024] * hm.SAT_N,
                "motion_lut": [1024] * hm.MOTION_N, "noise_lut": [200] * hm.NOISE_N})
    cfg.update(fields)
    return cfg


def flat(value, height=8, width=16):
    return np.full((height, width), value, dtype=np.int64)


def no_flags(height=8):
    return np.zeros(height, dtype=bool)


def merge(cfg, hg, lg, hg_flag=None, lg_flag=None):
    height = np.asarray(hg).shape[0]
    return hm.merge_frame(cfg, hg, lg, no_flags(height) if hg_flag is None else hg_flag,
                          no_flags(height) if lg_flag is None else lg_flag)


# LINEARIZE AND BLACK LEVELS

def linearize_cases():
    cfg = config(black_hg=64, black_lg=32, ratio=hm.R_MIN)
    hg = np.array([[0, 63, 64, 65, 4095]])
    lg = np.array([[0, 31, 32, 33, 4095]])
    h, p, l = hm.linearize(hg, lg, cfg)
    check("h below, at and above BLACK_HG", h, [[0, 0, 0, 1, 4031]])
    check("l below, at and above BLACK_LG", l, [[0, 0, 0, 16, 16 * 4063]])
    # R = 16.0 at LG full scale: l = 4095 * 16 * 16 = 1,048,320 sixteenths, out = 65,520
    cfg = config(ratio=hm.R_MAX)
    h, p, l = hm.linearize(np.array([[0]]), np.array([[4095]]), cfg)
    check("l at R 16.0 and LG full scale", [int(p[0, 0]), int(l[0, 0])],
          [4095 << 20, 1048320])
    res = merge(config(ratio=hm.R_MAX, mode=hm.MODE_LG), flat(0), flat(4095))
    check("LG only at R 16.0 full scale", res["out"][0, 0], 65520)
    # R = 1.0: l is exactly 16 g
    res = merge(config(ratio=hm.R_MIN, mode=hm.MODE_LG, black_lg=100), flat(0), flat(1234))
    check("LG only at R 1.0", res["out"][0, 0], 1134)
    # R = 5.3 = 0x54CCD: g = 1000 gives p = 347341000, l = (p + 2048) >> 12 = 84800,
    # lc = (p + 34816) >> 16 = 5300, out = (84800 + 8) >> 4 = 5300
    ratio = hm.ratio_register(5.3)
    check("R 5.3 register", ratio, 0x54CCD)
    h, p, l = hm.linearize(np.array([[0]]), np.array([[1000]]), config(ratio=ratio))
    check("l at R 5.3", [int(p[0, 0]), int(l[0, 0]), int((p[0, 0] + 34816) >> 16)],
          [347341000, 84800, 5300])
    # rounding of l: g = 3, R = 0x10001 gives p = 196611, l = (196611 + 2048) >> 12 = 48
    h, p, l = hm.linearize(np.array([[0]]), np.array([[3]]), config(ratio=0x10001))
    check("l rounding", l[0, 0], 48)
    # g = 1, R = 0x10800 (1.03125): p = 67584, l = 16.5 rounds up to 17, lc = 1.03 to 1
    h, p, l = hm.linearize(np.array([[0]]), np.array([[1]]), config(ratio=0x10800))
    check("l half rounds up", [int(l[0, 0]), int((p[0, 0] + 34816) >> 16)], [17, 1])


# MERGE BY HAND

def merge_cases():
    cfg = config(ratio=hm.R_MIN, motion_en=0)
    # w = 1024 (wsat one, motion off): out = h exactly
    res = merge(cfg, flat(1000), flat(1010))
    check("w one gives h", res["out"][3, 5], 1000)
    # wsat 512 at every level: w = 512, 1024 l + w (16 h - l) = 16 * 1024 * 1005 -> 1005.5 - 0.5
    res = merge(dict(cfg, sat_lut=[512] * hm.SAT_N), flat(1000), flat(1010))
    check("w one half", [res["w"][0, 0], res["out"][0, 0]], [512, 1005])
    # wsat 256: out = (1024 * 16160 + 256 * (16000 - 16160) + 8192) >> 14 = 1007.5 -> 1007
    res = merge(dict(cfg, sat_lut=[256] * hm.SAT_N), flat(1000), flat(1010))
    check("w one quarter", res["out"][0, 0], (1024 * 16160 + 256 * (16000 - 16160) + 8192) >> 14)
    # w = 0 gives (l + 8) >> 4: l = 16 * 1010
    res = merge(dict(cfg, sat_lut=[0] * hm.SAT_N), flat(1000), flat(1010))
    check("w zero gives l", res["out"][0, 0], 1010)
    # saturation table: HG = 3200 is knot 12 + 128, knots 12 and 13 are 1024 and 512 -> 768
    sat = [1024] * 13 + [512, 0, 0]
    res = merge(dict(cfg, sat_lut=sat), flat(3200), flat(800))
    check("wsat interpolated", res["wsat"][0, 0], 768)
    # HG = 4095 is knot 15 + 255 with the implied zero knot 16: (256 * 1024 - 1024 * 255 + 128) >> 8 = 4
    res = merge(dict(cfg, sat_lut=[1024] * 16), flat(4095), flat(1000))
    check("wsat at HG full scale", res["wsat"][0, 0], 4)
    # wsat is indexed by raw HG, before the black level
    res = merge(dict(cfg, sat_lut=sat, black_hg=200), flat(3200), flat(800))
    check("wsat before the black level", res["wsat"][0, 0], 768)
    # w0 = (ws wm + 512) >> 10: ws = 768 and wm = 1024 (motion off)
    check("w from ws and wm", res["w"][0, 0], 768)


def clamp_cases():
    # the largest sum is 2^14 h or 1024 l; out never exceeds 65,520
    cfg = config(ratio=hm.R_MAX, motion_en=0, sat_lut=[0] * hm.SAT_N)
    res = merge(cfg, flat(4095), flat(4095))
    check("largest merged output", res["out"].max(), 65520)
    check("blend clamps high", hm.blend(np.array([5000]), np.array([16 * 70000]), np.array([0])),
          [65535])
    check("blend clamps low", hm.blend(np.array([0]), np.array([0]), np.array([1024])), [0])
    res = merge(config(black_hg=4095, black_lg=4095), flat(100), flat(100))
    check("everything below black", res["out"].max(), 0)


# MODES

def mode_cases():
    rng = np.random.default_rng(7)
    hg = rng.integers(0, 4096, (8, 16))
    lg = rng.integers(0, 4096, (8, 16))
    base = config(ratio=hm.ratio_register(4.0), black_hg=64, black_lg=64, motion_en=1,
                  sat_lut=hm.sat_knots(), motion_lut=hm.motion_knots())
    merged = merge(base, hg, lg)
    h, p, l = hm.linearize(hg, lg, base)
    check("mode 1 is h", merge(dict(base, mode=hm.MODE_HG), hg, lg)["out"], h)
    check("mode 2 is l rounded", merge(dict(base, mode=hm.MODE_LG), hg, lg)["out"], (l + 8) >> 4)
    check("mode 3 merges as 0", merge(dict(base, mode=3), hg, lg)["out"], merged["out"])
    stats = [merge(dict(base, mode=mode), hg, lg)["stats"] for mode in range(4)]
    check("statistics in every mode", [s == stats[0] for s in stats], [True] * 4)
    off = merge(dict(base, motion_en=0), hg, lg)
    check("motion off: wm one", np.unique(off["wm"]), [1024])
    check("motion off: w is wsat", off["w"], (off["wsat"] * 1024 + 512) >> 10)
    check_true("random frames move wm", merged["wm"].min() < 1024)


# MOTION WEIGHT

def sigma_ratio_cases():
    # s = 200 (100 DN): RCP(NORM(200)) = RCP_T[72] = 83886, q = (100 * 83886 + 2^12) >> 13 = 1024
    check("q of one sigma", hm.ratio_q(np.array([100]), np.array([200])), [1024])
    check("q of four sigma", hm.ratio_q(np.array([400]), np.array([200])), [4096])
    check("q of zero", hm.ratio_q(np.array([0]), np.array([16])), [0])
    # q = 1024 d / (s / 2) within the table's error, for s from 16 to 4095
    s = np.arange(16, 4096)
    d = np.full(s.shape, 50000)
    q = hm.ratio_q(d, s)
    exact = 2048.0 * d / s
    check_true("q within 2^-9 of 2048 d / s", np.all(np.abs(q - exact) <= exact / 512 + 1),
               "worst %.1f" % np.max(np.abs(q - exact)))
    # noise index and table: SL = 9362 sits just below knot 1, n = (7 * 9362) >> 8 = 255
    noise = [100 + 10 * k for k in range(hm.NOISE_N)]
    check("noise index", hm.noise_index(np.array([9362, 9363, 146285, 0])), [255, 256, 3999, 0])
    # n = 255: (256 * 100 + 10 * 255 + 128) >> 8 = 110
    check("sigma interpolated", hm.sigma_of(np.array([9362]), noise), [110])
    check("sigma minimum", hm.sigma_of(np.array([0, 50000]), [0] * hm.NOISE_N), [16, 16])
    # motion table: q = 2560 is knot 10, q = 2688 halfway to knot 11
    motion = [1024] * 10 + [512, 0, 0, 0, 0, 0]
    check("wm interpolated", hm.motion_lookup(np.array([2560, 2688, 2816, 4095, 4096, 9000]),
                                              motion), [512, 256, 0, 0, 0, 0])
    # the implied zero knot 16: q = 4095 with every knot at one
    check("wm near four sigma", hm.motion_lookup(np.array([3840, 3968, 4095, 4096, 70000]),
                                                 [1024] * 16), [1024, 512, 4, 0, 0])


def box_cases():
    # one pixel of 100 at each corner, read through the mirrored boxes
    height, width = 8, 16
    plane = np.zeros((height, width), dtype=np.int64)
    plane[0, 0] = 100
    box = hm.box_sums(plane)
    # box rows of quad row 0 are 2, 1, 0, 1, 2, 3: row 0 once, row 1 twice
    check("box top-left quad", box[0, 0], 100)
    plane[:] = 0
    plane[1, 1] = 100
    check("box top-left, mirrored twice", hm.box_sums(plane)[0, 0], 400)
    check("box top-left, next quads", hm.box_sums(plane)[1, 1], 100)
    plane[:] = 0
    plane[height - 1, width - 1] = 100
    # box columns of the last quad are W - 4 .. W - 1, W - 2, W - 3: W - 1 once
    check("box bottom-right", hm.box_sums(plane)[-1, -1], 100)
    plane[:] = 0
    plane[height - 2, width - 2] = 100
    check("box bottom-right, mirrored twice", hm.box_sums(plane)[-1, -1], 400)
    plane[:] = 0
    plane[0, width - 2] = 7
    check("box top-right", hm.box_sums(plane)[0, -1], 14)
    # interior quad (2, 3) covers rows 2..7 and columns 4..9
    plane = np.arange(height * width).reshape(height, width)
    check("box interior", hm.box_sums(plane)[2, 3], int(plane[2:8, 4:10].sum()))
    # the flag rule: quad rows 0..3 of an 8-row frame read rows
    # {0..3}, {0..5}, {2..7}, {4..7} (mirrors included)
    for row, expected in ((0, [1, 1, 0, 0]), (3, [1, 1, 1, 0]), (6, [0, 0, 1, 1]),
                          (7, [0, 0, 1, 1])):
        flags = np.zeros(height, dtype=bool)
        flags[row] = True
        check("box flags of row %d" % row, hm.box_flags(flags).astype(int), expected)


def motion_cases():
    # a bar that is bright in LG only: the quads that see it get wm 0, the others one
    height, width = 16, 32
    cfg = config(width, height, ratio=hm.R_MIN, motion_en=1, noise_lut=[40] * hm.NOISE_N,
                 motion_lut=hm.motion_knots(), sat_lut=[1024] * hm.SAT_N)
    hg = flat(500, height, width)
    lg = hg.copy()
    lg[:, 14:18] = 3000
    res = merge(cfg, hg, lg)
    # quads 7 and 8 hold the bar, so quads 6 to 9 (columns 12 to 19) see it
    check("moving bar: wm 0 where a box sees it", res["wm"][8, 12:20], [0] * 8)
    check("moving bar: wm 1 outside", res["wm"][8, [0, 11, 20, 31]], [1024] * 4)
    check("moving bar takes LG", res["out"][8, 14:18], [3000] * 4)
    # the same bar clipped in both streams compares equal
    hg[:, 14:18] = 4095
    lg[:, 14:18] = 4095
    res = merge(cfg, hg, lg)
    check("clipped in both: static", np.unique(res["wm"]), [1024])
    # q at the limit: d = 36 * 50 with s = 16 is far beyond four sigma
    lg = flat(550, height, width)
    res = merge(cfg, flat(500, height, width), lg)
    check("q beyond four sigma", [res["q"][0, 0] >= 4096, res["wm"][0, 0]], [True, 0])
    check("statistics count low wm", res["stats"]["low_wm"], height * width)


# FLAGGED ROWS

def flag_cases():
    height, width = 16, 32
    cfg = config(width, height, ratio=hm.R_MIN, motion_en=1, noise_lut=[40] * hm.NOISE_N,
                 motion_lut=hm.motion_knots(), sat_lut=[512] * hm.SAT_N)
    hg = flat(1000, height, width)
    lg = flat(1200, height, width)
    hg_flag = no_flags(height)
    lg_flag = no_flags(height)
    hg_flag[5] = True
    lg_flag[9] = True
    lg_flag[12] = True
    hg_flag[12] = True
    res = merge(cfg, hg, lg, hg_flag, lg_flag)
    # row 5 takes LG alone, rows 9 and 12 HG alone
    check("HG flagged row takes LG", np.unique(res["out"][5]), [1200])
    check("LG flagged row takes HG", np.unique(res["out"][9]), [1000])
    check("both flagged takes HG", np.unique(res["out"][12]), [1000])
    check("weights of flagged rows", [res["w"][5, 0], res["w"][9, 0], res["w"][12, 0]],
          [0, 1024, 1024])
    # rows 2..15 have a flagged row in the box; quad row 0 (rows 0, 1) reads rows 0..3 only
    check("flagged box forces wm", [res["wm"][y, 0] for y in (0, 1, 2, 3, 15)],
          [0, 0, 1024, 1024, 1024])
    # HG and LG differ by 200 DN against a sigma of 20 DN: where the box is clean, wm is zero
    check("forced wm blends, clean box takes LG", [res["out"][3, 0], res["out"][0, 0]],
          [1100, 1200])
    check("flagged statistics", [res["stats"]["flagged_hg"], res["stats"]["flagged_lg"]], [2, 2])
    # a flag at row 0 reaches the mirror in quad row 0 and row 1 in quad row 1
    hg_flag = no_flags(height)
    hg_flag[0] = True
    res = merge(cfg, hg, lg, hg_flag, no_flags(height))
    check("mirrored flag", [res["wm"][y, 0] for y in (0, 2, 3, 4)], [1024, 1024, 1024, 0])


def statistics_cases():
    cfg = config(ratio=hm.R_MIN, motion_en=0, sat_lut=hm.sat_knots(3072, 3840))
    hg = flat(1000)
    hg[0, :5] = 3840              # knot 15, zero
    hg[1, :3] = 4095
    hg[2, :2] = 3839              # just above zero: (256 * 0 + ...) of knots 14 and 15
    res = merge(cfg, hg, flat(1000))
    check("sat counts wsat zero", res["stats"]["sat"], 8)
    check("wsat just below the zero knot", res["wsat"][2, 0] > 0, True)
    check("low wm zero with motion off", res["stats"]["low_wm"], 0)


# SCALAR MODEL

def scalar_merge(cfg, hg, lg, fh, fl):
    """Pixel by pixel from the formulas, in Python integers"""
    height, width = len(hg), len(hg[0])

    def mirror(v, n):
        if v < 0:
            return -v
        if v > n - 1:
            return 2 * (n - 1) - v
        return v

    def interp(table, index):
        k, f = index >> 8, index & 255
        return (256 * table[k] + (table[k + 1] - table[k]) * f + 128) >> 8

    def rcp(x):
        e = x.bit_length() - 1
        n = x << (15 - e) if e <= 15 else x >> (e - 15)
        i, g = (n >> 8) & 0x7F, n & 0xFF
        t0, t1 = int(m.RCP_T[i]), int(m.RCP_T[i + 1])
        return t0 - (((t0 - t1) * g + 128) >> 8)

    def lin(y, x):
        h = max(int(hg[y][x]) - cfg["black_hg"], 0)
        p = max(int(lg[y][x]) - cfg["black_lg"], 0) * cfg["ratio"]
        return h, p

    out = [[0] * width for _ in range(height)]
    wms = [[0] * width for _ in range(height)]
    noise = list(cfg["noise_lut"])
    motion = list(cfg["motion_lut"]) + [0]
    sat = list(cfg["sat_lut"]) + [0]
    for y in range(height):
        for x in range(width):
            y0, x0 = 2 * (y // 2) - 2, 2 * (x // 2) - 2
            sh = sl = 0
            flagged = False
            for i in range(6):
                yy = mirror(y0 + i, height)
                flagged |= bool(fh[yy]) or bool(fl[yy])
                for j in range(6):
                    h, p = lin(yy, mirror(x0 + j, width))
                    sh += min(h, cfg["clip"])
                    sl += min((p + 34816) >> 16, cfg["clip"])
            d = abs(sh - sl)
            s = max(interp(noise, (7 * sl) >> 8), 16)
            e = s.bit_length() - 1
            q = (d * rcp(s) + (1 << (e + 5))) >> (e + 6)
            wm0 = 0 if q >= 4096 else interp(motion, q)
            wm = 1024 if (not cfg["motion_en"] or flagged) else wm0
            h, p = lin(y, x)
            l = (p + 2048) >> 12
            ws = interp(sat, int(hg[y][x]))
            w = 1024 if fl[y] else (0 if fh[y] else (ws * wm + 512) >> 10)
            if cfg["mode"] == 1:
                value = h
            elif cfg["mode"] == 2:
                value = (l + 8) >> 4
            else:
                value = min(max((1024 * l + w * (16 * h - l) + 8192) >> 14, 0), 65535)
            out[y][x] = value
            wms[y][x] = wm
    return out, wms


def random_frames():
    rng = np.random.default_rng(11)
    for trial in range(24):
        height = int(rng.choice([8, 10, 12]))
        width = int(rng.choice([16, 20, 24]))
        ratio = int(rng.integers(hm.R_MIN, hm.R_MAX + 1))
        scene = rng.uniform(0, 60000, (height, width)) * (rng.random() ** 2)
        sensor = hm.Sensor(ratio / 65536.0, black_hg=int(rng.integers(0, 200)),
                           black_lg=int(rng.integers(0, 200)))
        hg, lg = sensor.capture(scene, rng)
        if trial % 3 == 0:
            hg = rng.integers(0, 4096, (height, width))
            lg = rng.integers(0, 4096, (height, width))
        cfg = sensor.cfg(width=width, height=height, ratio=ratio, mode=int(rng.integers(0, 4)),
                         motion_en=int(rng.integers(0, 2) or trial % 4 == 1),
                         clip=int(rng.integers(100, 4096)),
                         sat_lut=[int(v) for v in rng.integers(0, 1025, hm.SAT_N)],
                         motion_lut=[int(v) for v in rng.integers(0, 1025, hm.MOTION_N)],
                         noise_lut=[int(v) for v in rng.integers(0, 4096, hm.NOISE_N)])
        fh = rng.random(height) < 0.1
        fl = rng.random(height) < 0.1
        res = hm.merge_frame(cfg, hg, lg, fh, fl)
        out, wm = scalar_merge(cfg, hg.tolist(), lg.tolist(), fh.tolist(), fl.tolist())
        check("random frame %d against the scalar model" % trial, res["out"], out)
        check("random frame %d wm" % trial, res["wm"], wm)


# FLOAT MODEL

def float_cases():
    rng = np.random.default_rng(5)
    height, width = 32, 64
    no = no_flags(height)
    for ratio in (1.0, 4.0, 5.3, 16.0):
        sensor = hm.Sensor(ratio)
        cfg = sensor.cfg(width=width, height=height)
        scene = rng.uniform(0, 4000 * ratio, (height, width))
        hg, lg = sensor.capture(scene, rng)
        res = hm.merge_frame(cfg, hg, lg, no, no)
        given = hf.merge_frame(cfg, hg, lg, no, no, wm=res["wm"])
        error = np.abs(res["out"] - given)
        check_true("float with the bit-exact wm at R %.1f" % ratio,
                   error.max() <= 1.0 and error.mean() <= 0.5,
                   "MAE %.3f, max %.3f" % (error.mean(), error.max()))
        for mode in (hm.MODE_HG, hm.MODE_LG):
            exact = hf.merge_frame(dict(cfg, mode=mode), hg, lg, no, no)
            bits = hm.merge_frame(dict(cfg, mode=mode), hg, lg, no, no)["out"]
            check_true("float mode %d at R %.1f" % (mode, ratio),
                       np.abs(bits - exact).max() <= 0.5 + 1.0 / 32)
    # the float weight matches on a static flat scene, where wm stays one
    sensor = hm.Sensor(4.0)
    cfg = sensor.cfg(width=width, height=height)
    hg, lg = sensor.capture(np.full((height, width), 800.0), rng)
    res = hm.merge_frame(cfg, hg, lg, no, no)
    own = hf.merge_frame(cfg, hg, lg, no, no)
    error = np.abs(res["out"] - own)
    check_true("float with its own wm on a flat", error.mean() <= 0.1 and error.max() <= 2,
               "MAE %.3f, max %.3f" % (error.mean(), error.max()))
    # flagged rows follow the same rules in float
    fh = no.copy()
    fh[3] = True
    fl = no.copy()
    fl[20] = True
    bits = hm.merge_frame(cfg, hg, lg, fh, fl)
    exact = hf.merge_frame(cfg, hg, lg, fh, fl)
    check_true("float flagged rows", np.abs(bits["out"] - exact).max() <= 1.0)


# REGISTERS AND TABLES

def register_cases():
    cfg = hm.default_cfg()
    cfg.update({"width": 3840, "height": 64, "mode": 2, "motion_en": 1, "black_hg": 64,
                "black_lg": 65, "ratio": 0x54CCD, "clip": 4000,
                "sat_lut": list(range(16)), "noise_lut": list(range(100, 117)),
                "motion_lut": list(range(200, 216))})
    writes = dict(hm.cfg_to_writes(cfg))
    check("register writes", [writes[a] for a in (hm.REG_CTRL, hm.REG_GEOMETRY, hm.REG_BLACK_HG,
                                                  hm.REG_BLACK_LG, hm.REG_RATIO, hm.REG_CLIP)],
          [6, (64 << 16) | 3840, 64, 65, 0x54CCD, 4000])
    check("table writes", [writes[hm.REG_SAT_BASE + 60], writes[hm.REG_NOISE_BASE + 64],
                           writes[hm.REG_MOTION_BASE]], [15, 116, 200])
    check("write count", len(hm.cfg_to_writes(cfg)), 6 + 16 + 17 + 16)
    check("reset context", [hm.default_cfg()[k] for k in ("ratio", "clip", "mode", "motion_en")],
          [0x10000, 3968, 0, 0])
    check("ratio registers", [hm.ratio_register(r) for r in (1.0, 4.0, 16.0, 0.5, 20.0)],
          [0x10000, 0x40000, 0x100000, 0x10000, 0x100000])
    check("saturation knots", hm.sat_knots(3072, 3840)[11:], [1024, 1024, 683, 341, 0])
    check("motion knots", hm.motion_knots(3.0, 4.0)[11:], [1024, 1024, 768, 512, 256])
    # knot 1 at 260.06 electrons, R = 4: 12 sqrt(264.06 + 16 (16.25 + 4)) = 291.0
    knots = hm.Sensor(4.0).noise_knots()
    check("noise knots", [knots[0], knots[1], knots[16]], [99, 291, 0])


def main():
    linearize_cases()
    merge_cases()
    clamp_cases()
    mode_cases()
    sigma_ratio_cases()
    box_cases()
    motion_cases()
    flag_cases()
    statistics_cases()
    random_frames()
    float_cases()
    register_cases()
    print("hdr_selftest: %d passed, %d failed" % (len(CHECKS) - len(FAILURES), len(FAILURES)))
    sys.exit(1 if FAILURES else 0)


if __name__ == "__main__":
    main()
