#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_dm_float  # noqa: E402
import stn_dm_model as dm  # noqa: E402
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


def config(width, height, phase=0, threshold=0, chroma=0, csw=None, cnoise=None, crange=None):
    cfg = dm.default_cfg()
    cfg.update({"width": width, "height": height, "phase": phase, "threshold": threshold,
                "chroma_en": chroma})
    cfg["csw"] = csw or [0] * dm.CSW_N
    cfg["cnoise"] = cnoise or [0] * dm.CNOISE_N
    cfg["crange"] = crange or [0] * dm.CRANGE_N
    return cfg


# GREEN BY HAND

def green_cases():
    # R site (4, 4) of an RGGB frame: row 100 200 [300] 400 500, column 1000 50 [300] 900 2000
    raw = np.full((8, 16), 7, dtype=np.int64)
    raw[4, 2:7] = [100, 200, 300, 400, 500]
    raw[2:7, 4] = [1000, 50, 300, 900, 2000]
    # lH = 0, gH = 200, eH = 1200; lV = -2400, gV = 3250, eV = -500
    green, green8, decision = dm.green_plane(raw, 0, 0)
    check("green horizontal", [green[4, 4], green8[4, 4], decision[4, 4]],
          [300, 2400, dm.HORIZONTAL])
    # T = 3050 makes gH + T = gV, which is not below it: the mean G8 = 1200 - 500 = 700,
    # 87.5 DN, rounds up to G = (700 + 4) >> 3 = 88
    green, green8, decision = dm.green_plane(raw, 0, 3050)
    check("green mean at the threshold", [green[4, 4], green8[4, 4], decision[4, 4]],
          [88, 700, dm.MEAN])
    green, green8, decision = dm.green_plane(raw, 0, 3049)
    check("green horizontal below the threshold", [green[4, 4], decision[4, 4]],
          [300, dm.HORIZONTAL])
    # transposed: the vertical estimate
    green, green8, decision = dm.green_plane(transpose_frame(raw), 0, 0)
    check("green vertical", [green[4, 4], green8[4, 4], decision[4, 4]],
          [300, 2400, dm.VERTICAL])
    # a G site keeps its raw value, G8 = 8 I, and the decision is -1
    check("green at a G site", [green[4, 7], green8[4, 7], decision[4, 7]], [7, 56, -1])

    # negative estimate clamps to 0: row 4000 0 [0] 0 4000 gives lH = -8000, gH = 8000,
    # eH = -8000, and a flat column of 0 gives gV = 0, eV = 0: vertical, S = 0, G = 0
    raw = np.zeros((8, 16), dtype=np.int64)
    raw[4, 2] = 4000
    raw[4, 6] = 4000
    green, green8, decision = dm.green_plane(raw, 0, 0)
    check("green vertical flat", [green[4, 4], green8[4, 4], decision[4, 4]],
          [0, 0, dm.VERTICAL])
    # with T = 9000 the mean S = -8000 + 0 clamps to G8 = 0
    green, green8, decision = dm.green_plane(raw, 0, 9000)
    check("green clamp low", [green[4, 4], green8[4, 4], decision[4, 4]], [0, 0, dm.MEAN])
    # 4095 all round and 0 at two sides: horizontal estimate of 2 (4095 + 4095) + 8190 - 0 - 0
    raw = np.full((8, 16), 4095, dtype=np.int64)
    raw[4, 2] = 0
    raw[4, 6] = 0
    green, green8, decision = dm.green_plane(raw, 0, 10000)
    # eH = 16380 + 8190 = 24570, eV = 16380: S = 40950 clamps to G8 = 32760, G = 4095
    check("green clamp high", [green[4, 4], green8[4, 4], decision[4, 4]],
          [4095, 32760, dm.MEAN])
    # G rounds halves up: 3/8 and 4/8, 12/8, and two values just below the top
    check("green rounding", dm.round_eighths([3, 4, 12, 32756, 32759]), [0, 1, 2, 4095, 4095])


def transpose_frame(raw):
    out = np.full((8, 16), 7, dtype=np.int64)
    out[2:7, 4] = raw[4, 2:7]
    out[4, 2:7] = raw[2:7, 4]
    return out


def green_mirror_cases():
    # R at (0, 0) of RGGB: columns -1, -2 read 1, 2 and rows -1, -2 read 1, 2
    raw = np.full((8, 16), 500, dtype=np.int64)
    raw[0, 0:3] = [1000, 600, 800]
    raw[1:3, 0] = [100, 900]
    # lH = 2000 - 800 - 800 = 400, gH = 0 + 400, eH = 2 (1200) + 400 = 2800
    # lV = 2000 - 1800 = 200, gV = 0 + 200, eV = 2 (200) + 200 = 600: vertical, G = (1200 + 4) >> 3
    green, _, decision = dm.green_plane(raw, 0, 0)
    check("green mirror top left", [green[0, 0], decision[0, 0]], [150, dm.VERTICAL])
    # B at (7, 15) of RGGB: column 16 reads 14, 17 reads 13, row 8 reads 6, row 9 reads 5
    raw = np.full((8, 16), 500, dtype=np.int64)
    raw[7, 13:16] = [300, 1000, 2000]
    raw[5:7, 15] = [2500, 1900]
    # lH = 4000 - 600 = 3400, gH = 0 + 3400, eH = 2 (2000) + 3400 = 7400
    # lV = 4000 - 5000 = -1000, gV = 0 + 1000, eV = 2 (3800) - 1000 = 6600: vertical
    green, _, decision = dm.green_plane(raw, 0, 0)
    check("green mirror bottom right", [green[7, 15], decision[7, 15]],
          [(2 * 6600 + 4) >> 3, dm.VERTICAL])
    # GRBG: R at (0, 15) and B at (7, 0)
    raw = np.full((8, 16), 500, dtype=np.int64)
    raw[0, 13:16] = [0, 400, 1000]
    # lH = 2000 - 0 - 0 = 2000, gH = 2000, eH = 1600 + 2000 = 3600; lV = 1000, gV = 1000,
    # eV = 2000 + 1000 = 3000: vertical, G = (6000 + 4) >> 3 = 750
    green, _, decision = dm.green_plane(raw, 1, 0)
    check("green mirror top right", [green[0, 15], decision[0, 15]], [750, dm.VERTICAL])
    raw = np.full((8, 16), 500, dtype=np.int64)
    raw[5:8, 0] = [100, 300, 700]
    # lV = 1400 - 200 = 1200, gV = 1200, eV = 1200 + 1200 = 2400; lH = 400, gH = 400,
    # eH = 2000 + 400 = 2400: horizontal, G = (4800 + 4) >> 3 = 600
    green, _, decision = dm.green_plane(raw, 1, 0)
    check("green mirror bottom left", [green[7, 0], decision[7, 0]], [600, dm.HORIZONTAL])


# RED AND BLUE BY HAND

def red_blue_cases():
    # With G8 given, D8 = 8 I - G8 at the R and B sites of RGGB; Cr and Cb are in quarters
    height, width = 8, 16
    raw = np.full((height, width), 1000, dtype=np.int64)
    green8 = np.full((height, width), 8000, dtype=np.int64)
    # G site (2, 3), a red row: R at (2, 2) and (2, 4), B at (1, 3) and (3, 3)
    raw[2, 2] = 997                             # D8 = -24
    green8[2, 4] = 8003                         # D8 = -3: (-27 + 2) >> 2 = -7
    raw[1, 3], raw[3, 3] = 1006, 1001           # D8 = 8048 - 7999 = 49 and 8
    green8[1, 3] = 7999                         # (57 + 2) >> 2 = 14
    cr, cb, decision = dm.red_blue(raw, green8, 0, 0)
    check("rb at a G site of a red row", [cr[2, 3], cb[2, 3], decision[2, 3]], [-7, 14, -1])
    # G site (3, 2), a blue row: B at (3, 1) and (3, 3), R at (2, 2) and (4, 2)
    raw[3, 1] = 996                             # B: D8 = -32 and 8: (-24 + 2) >> 2 = -6
    raw[4, 2] = 1002                            # R: D8 = -24 and 16: (-8 + 2) >> 2 = -2
    cr, cb, decision = dm.red_blue(raw, green8, 0, 0)
    check("rb at a G site of a blue row", [cr[3, 2], cb[3, 2]], [-2, -6])

    # R site (4, 4): diagonal B sites (3, 3), (5, 5), (3, 5), (5, 3)
    raw = np.full((height, width), 1000, dtype=np.int64)
    green8 = np.full((height, width), 8000, dtype=np.int64)
    raw[4, 4] = 1200                            # D8 = 1600: Cr = 1601 >> 1 = 800
    raw[3, 3], raw[5, 5], raw[3, 5], raw[5, 3] = 1010, 1030, 1100, 1500
    # dD1 = |1010 - 1030| + 0 = 20, dD2 = |1100 - 1500| = 400: first, (80 + 240 + 2) >> 2 = 80
    cr, cb, decision = dm.red_blue(raw, green8, 0, 0)
    check("rb diagonal first", [cr[4, 4], cb[4, 4], decision[4, 4]], [800, 80, dm.DIAG_FIRST])
    # G8 = 8005 at the center: D8 = 1595 and Cr = 1596 >> 1 = 798, a half rounded up, while
    # the rounded G = 8009 >> 3 = 1001 adds 2 to both gradients: dD1 = 22, dD2 = 402
    green8[4, 4] = 8005
    cr, cb, decision = dm.red_blue(raw, green8, 0, 0)
    check("rb own half", [cr[4, 4], cb[4, 4], decision[4, 4]], [798, 80, dm.DIAG_FIRST])
    # G8(3, 3) = 7996 is 999.5 DN and rounds to G = 1000, so dD1 = 20 and dD2 = 400 again,
    # while D8(3, 3) = 8080 - 7996 = 84 makes S1 = 324. T = 380: 20 + 380 = 400 is not below
    # 400, so the mean (324 + 4800 + 4) >> 3 = 641
    green8[4, 4] = 8000
    green8[3, 3] = 7996
    cr, cb, decision = dm.red_blue(raw, green8, 0, 380)
    check("rb diagonal mean", [cb[4, 4], decision[4, 4]], [641, dm.DIAG_MEAN])
    # T = 379 is one below: the first diagonal, (324 + 2) >> 2 = 81. A G truncated to 999
    # would give dD1 = 21 and the mean.
    cr, cb, decision = dm.red_blue(raw, green8, 0, 379)
    check("rb diagonal rounded G", [cb[4, 4], decision[4, 4]], [81, dm.DIAG_FIRST])
    # rounded G enters the gradients: G(4, 4) = 1200 makes dD2 = 400 + |2400 - 2000| = 800,
    # and G8(3, 3) = 13596 rounds to G = 1700, so dD1 = 20 + |2400 - 1700 - 1000| = 320
    green8[4, 4] = 9600
    green8[3, 3] = 13596
    cr, cb, decision = dm.red_blue(raw, green8, 0, 0)
    # D8(3, 3) = 8080 - 13596 = -5516 and D8(5, 5) = 240 differ by more than 4096, so the
    # pair splits and G(5, 5) = 1000, nearer G = 1200 than 1700, counts twice:
    # (480 + 2) >> 2 = 120, inside the limits -760 and 1200 of the raw range 1010..1500
    check("rb diagonal with G", [cr[4, 4], cb[4, 4], decision[4, 4]],
          [0, 120, dm.DIAG_FIRST])
    # the second diagonal, at a B site of BGGR (4, 4): (800 + 4000 + 2) >> 2 = 1200
    raw = np.full((height, width), 1000, dtype=np.int64)
    green8 = np.full((height, width), 8000, dtype=np.int64)
    raw[3, 3], raw[5, 5], raw[3, 5], raw[5, 3] = 1000, 1900, 1100, 1500
    cr, cb, decision = dm.red_blue(raw, green8, 3, 0)
    check("rb diagonal second", [cr[4, 4], cb[4, 4], decision[4, 4]],
          [1200, 0, dm.DIAG_SECOND])
    # negative halves round up: D8 = -24, -20, -8, -8 give S1 + S2 = -60, (-60 + 4) >> 3 = -7,
    # and D8 = -3 at the center gives Cr = (-3 + 1) >> 1 = -1. G(5, 5) = 8008 >> 3 = 1001
    # makes dD1 = 1 + 1 = 2 and dD2 = 0, which T = 10 turns into the mean.
    raw = np.full((height, width), 1000, dtype=np.int64)
    raw[3, 3], raw[5, 5], raw[3, 5], raw[5, 3] = 997, 998, 999, 999
    green8[5, 5] = 8004
    green8[4, 4] = 8003
    cr, cb, decision = dm.red_blue(raw, green8, 0, 10)
    check("rb negative halves", [cr[4, 4], cb[4, 4], decision[4, 4]], [-1, -7, dm.DIAG_MEAN])


def red_blue_split_cases():
    # G site (2, 3) of RGGB, a red row: R at (2, 2) and (2, 4), B at (1, 3) and (3, 3)
    height, width = 8, 16
    raw = np.full((height, width), 1000, dtype=np.int64)
    green8 = np.full((height, width), 8000, dtype=np.int64)
    # D8 = 0 and 4096 differ by exactly 4096: the mean (4096 + 2) >> 2 = 1024
    raw[2, 4] = 1512
    cr, cb, decision, pairs = dm.red_blue_pairs(raw, green8, 0, 0)
    check("rb split bound", [cr[2, 3], pairs[2, 3]], [1024, dm.PAIR_NEAR])
    # D8 = 4097 splits, and G(2, 2) = G(2, 4) = 1000 are as near: (4097 + 2) >> 2 = 1024,
    # inside the limits (8000 + 1 - 8000) >> 1 = 0 and (12096 + 1 - 8000) >> 1 = 2048
    green8[2, 4] = 7999
    cr, cb, decision, pairs = dm.red_blue_pairs(raw, green8, 0, 0)
    check("rb split tie", [cr[2, 3], pairs[2, 3]], [1024, dm.PAIR_MEAN])
    # center G = 200: the left side with G = 100 is nearer than the right with G = 3000, and
    # D8 = 8000 - 800 = 7200 counts twice, (14400 + 2) >> 2 = 3600, above the upper limit
    # (8000 + 1 - 1600) >> 1 = 3200
    raw[2, 3], green8[2, 3] = 200, 1600
    green8[2, 2] = 800
    raw[2, 4], green8[2, 4] = 300, 24000
    cr, cb, decision, pairs = dm.red_blue_pairs(raw, green8, 0, 0)
    check("rb split first limited", [cr[2, 3], pairs[2, 3]], [3200, dm.PAIR_FIRST])
    # center G = 3000 and the right side G = 3100 nearer: D8 = 2400 - 24800 = -22400 counts
    # twice, (-44800 + 2) >> 2 = -11200, below the lower limit (2400 + 1 - 24000) >> 1 = -10800
    raw[2, 3], green8[2, 3] = 3000, 24000
    green8[2, 4] = 24800
    cr, cb, decision, pairs = dm.red_blue_pairs(raw, green8, 0, 0)
    check("rb split second limited", [cr[2, 3], pairs[2, 3]], [-10800, dm.PAIR_SECOND])


def red_blue_mirror_cases():
    height, width = 8, 16
    green8 = np.full((height, width), 16000, dtype=np.int64)
    # R at (0, 0) of RGGB: the B diagonals (-1, -1), (1, 1), (-1, 1), (1, -1) all read (1, 1)
    raw = np.full((height, width), 2000, dtype=np.int64)
    raw[1, 1] = 2100                            # D8 = 800: (3200 + 4) >> 3 = 400
    cr, cb, decision = dm.red_blue(raw, green8, 0, 0)
    check("rb mirror corner", [cb[0, 0], decision[0, 0]], [400, dm.DIAG_MEAN])
    # G at (0, 1): column mean of B at (-1, 1) and (1, 1), both (1, 1): (1600 + 2) >> 2 = 400
    check("rb mirror top G", [cb[0, 1], cr[0, 1]], [400, 0])
    # G at (7, 0) of RGGB sits in a blue row: row mean of B at (7, -1) = (7, 1) and (7, 1),
    # D8 = -792: (-1584 + 2) >> 2 = -396
    raw = np.full((height, width), 2000, dtype=np.int64)
    raw[7, 1] = 1901
    cr, cb, decision = dm.red_blue(raw, green8, 0, 0)
    check("rb mirror left G", [cb[7, 0], cr[7, 0]], [-396, 0])
    # G at (6, 15) of RGGB sits in a red row: R at (6, 14) and (6, 16) = (6, 14),
    # D8 = 18664 - 16001 = 2663: (5326 + 2) >> 2 = 1332, a half rounded up
    raw = np.full((height, width), 2000, dtype=np.int64)
    raw[6, 14] = 2333
    green8[6, 14] = 16001
    cr, cb, decision = dm.red_blue(raw, green8, 0, 0)
    check("rb mirror right G", [cr[6, 15], cb[6, 15]], [1332, 0])


# CHROMA ARITHMETIC BY HAND

def chroma_cases():
    # the reciprocal of NORM(1040400) = 1040400 >> 4 = 65025: i = 126, g = 1,
    # T[126] = 66052, T[127] = 65793, RCP = 66052 - ((259 + 128) >> 8) = 66051
    check("norm", m.norm(1040400), 65025)
    check("rcp", m.rcp(65025), 66051)
    # SIGMA_C at G = 1000 with knots 16k + 40: k = 3, f = 232,
    # (256 * 88 + 16 * 232 + 128) >> 8 = (22528 + 3712 + 128) >> 8 = 103
    cnoise = [16 * k + 40 for k in range(dm.CNOISE_N)]
    check("sigma_c", dm.sigma_c(1000, cnoise), 103)
    check("sigma_c floor", dm.sigma_c(0, [3] * dm.CNOISE_N), 16)
    # a falling knot pair: k = 0, f = 128, (256 * 100 - 50 * 128 + 128) >> 8 = 75
    check("sigma_c falling", dm.sigma_c(128, [100, 50] + [0] * 15), 75)
    # RATIO(100, 160): e = 7, NORM = 160 << 8 = 40960, i = 32, g = 0, RCP = T[32] = 104858,
    # (100 * 104858 + 512) >> 10 = 10240
    check("ratio", m.ratio(100, 160), 10240)
    # the chroma ratio takes d in quarters: (400 * 104858 + 2^11) >> 12 = 10240 again, and
    # one quarter more, (401 * 104858 + 2^11) >> 12 = 42050106 >> 12 = 10266
    check("chroma ratio", dm.chroma_ratio([400, 401], 160), [10240, 10266])
    # WR at v = 300 with CRANGE[1] = 200, CRANGE[2] = 100: k = 1, f = 44,
    # (256 * 200 - 100 * 44 + 8) >> 4 = (51200 - 4400 + 8) >> 4 = 2925
    crange = [255, 200, 100] + [50] * 13
    check("range weight", dm.range_weight(300, crange), 2925)
    # the last knot falls to zero: v = 4000, k = 15, f = 160, (256 * 50 - 50 * 160 + 8) >> 4 = 300
    check("range weight last knot", dm.range_weight(4000, crange), 300)
    check("range weight beyond", dm.range_weight([4095, 4096, 9000], crange), [3, 0, 0])
    # signed mean with a lone center weight: w = 255 * 4080 = 1040400, SR = 400 w in quarters,
    # (416160000 * 66051 + 2^37) >> 38 = 100, and the sign is kept
    check("signed mean", dm.signed_mean([416160000, -416160000, 0], 1040400), [100, -100, 0])
    # clamp of the magnitude: SR = 20000 SW, 5000 DN
    check("signed mean clamp", dm.signed_mean([20000 * 1040400, -20000 * 1040400], 1040400),
          [4095, -4095])
    # SW = 1: q = RCP(32768) = 2^17, so SR = 202 quarters, 50.5 DN, rounds up to
    # (202 * 2^17 + 2^18) >> 19 = 51, and SR = 201 rounds down to 50
    # The magnitude is rounded, so -50.5 DN goes to -51.
    check("signed mean half", dm.signed_mean([202, 201, -202, -203], 1), [51, 50, -51, -51])
    # SW = 3: RCP(NORM(3)) = RCP(49152) = T[64] - 0 = 87381, just below 2^18 / 3, so
    # SR = 6, exactly half a DN, gives (524286 + 2^19) >> 20 = 0, and SR = 7 gives
    # (611667 + 524288) >> 20 = 1
    check("signed mean small", dm.signed_mean([6, 7], 3), [0, 1])
    # weight classes
    check("classes", [dm.weight_class(dy, dx) for dy, dx in
                      [(0, 0), (0, 2), (-2, 0), (2, 2), (-4, 0), (0, 4), (2, -4), (-4, 2), (4, 4)]],
          [0, 1, 1, 2, 3, 3, 4, 4, 5])


def chroma_filter_cases():
    height, width = 8, 16
    green = np.full((height, width), 1000, dtype=np.int64)
    cr = np.zeros((height, width), dtype=np.int64)
    cb = np.zeros((height, width), dtype=np.int64)
    # every weight zero but the forced center of 1: each pixel keeps its own differences,
    # rounded to whole DN (202 quarters is 50.5 DN)
    cr[3, 5] = 200
    cb[3, 5] = -280
    cr[3, 7] = 202
    cfg = config(width, height, chroma=1)
    red, green_out, blue = dm.chroma_filter(green, cr, cb, cfg)
    check("chroma lone center", [red[3, 5], blue[3, 5], green_out[3, 5], red[3, 7]],
          [1050, 930, 1000, 1051])
    # off: R = clamp(G + ((Cr + 2) >> 2))
    cr[0, 0] = -8000
    cb[0, 0] = 14000
    cr[1, 1] = 6                                # 1.5 DN rounds up to 2
    cb[1, 1] = -6                               # -1.5 DN rounds up to -1
    cr[1, 2] = 5                                # 1.25 DN rounds to 1
    red, green_out, blue = dm.chroma_filter(green, cr, cb, config(width, height))
    check("chroma off clamp", [red[0, 0], blue[0, 0]], [0, 4095])
    check("chroma off rounding", [red[1, 1], blue[1, 1], red[1, 2]], [1002, 999, 1001])
    # Equal weights everywhere with a range LUT of 255 out to 4 sigma. At (4, 6) every tap of
    # class 1 and above reads 0 and the center 100, the sigma is far above the differences.
    cr = np.zeros((height, width), dtype=np.int64)
    cb = np.zeros((height, width), dtype=np.int64)
    cr[4, 6] = 400                              # 100 DN
    cfg = config(width, height, chroma=1, csw=[255, 0, 0, 0, 0, 0],
                 cnoise=[4095] * dm.CNOISE_N, crange=[255] * dm.CRANGE_N)
    red, _, blue = dm.chroma_filter(green, cr, cb, cfg)
    check("chroma center class only", [red[4, 6], blue[4, 6], red[4, 4]], [1100, 1000, 1000])
    # Class 1 weight 255 as well: the center sees itself and four zero taps at distance 2.
    # s = 4095: e = 11, NORM = 4095 << 4 = 65520, i = 127, g = 240,
    # RCP = 65793 - ((257 * 240 + 128) >> 8) = 65793 - 241 = 65552, d = 400 quarters,
    # v = (400 * 65552 + 2^15) >> 16 = 400, WR = (256 * 255 + 0 + 8) >> 4 = 4080,
    # every w = 1040400, SW = 5 w, SR = 400 w: NORM(5202000) = 5202000 >> 7 = 40640,
    # i = 30, g = 192, T[30] = 106184, T[31] = 105517, RCP = 106184 - ((667 * 192 + 128) >> 8)
    # = 106184 - 500 = 105684, Cr' = (416160000 * 105684 + 2^40) >> 41 = 20
    cfg["csw"] = [255, 255, 0, 0, 0, 0]
    red, _, blue = dm.chroma_filter(green, cr, cb, cfg)
    check("chroma five taps", [red[4, 6], blue[4, 6]], [1020, 1000])
    # a neighbour two pixels off sees the center as one of its five taps: also 20
    check("chroma five taps neighbour", [red[4, 8], red[2, 6], red[4, 5]], [1020, 1020, 1000])
    # Mirror: at (0, 0) the taps at dy = -2 and dx = -2 read (2, 0) and (0, 2), so the center
    # counts once and (2, 0) and (0, 2) twice each
    cr = np.zeros((height, width), dtype=np.int64)
    cr[2, 0] = 800
    red, _, _ = dm.chroma_filter(green, cr, cb, cfg)
    # SR = 2 * 800 w over SW = 5 w: 320 quarters, 80 DN, within rounding of the reciprocal
    check("chroma mirror top left", red[0, 0], 1080)
    cr = np.zeros((height, width), dtype=np.int64)
    cr[height - 3, width - 1] = 800
    red, _, _ = dm.chroma_filter(green, cr, cb, cfg)
    check("chroma mirror bottom right", red[height - 1, width - 1], 1080)


# SCALAR REFERENCE ON RANDOM FRAMES

def mirror(v, size):
    if v < 0:
        return -v
    if v > size - 1:
        return 2 * (size - 1) - v
    return v


def color_of(phase, y, x):
    if (y % 2, x % 2) == dm.RED_SITE[phase]:
        return "R"
    if (y % 2, x % 2) == dm.BLUE_SITE[phase]:
        return "B"
    return "G"


def scalar_demosaic(raw, cfg):
    """Pixel by pixel, straight from the formulas"""
    height, width = raw.shape
    phase, t = cfg["phase"], cfg["threshold"]

    def i_at(y, x):
        return int(raw[mirror(y, height), mirror(x, width)])

    green8 = np.zeros((height, width), dtype=np.int64)
    h_count = v_count = 0
    for y in range(height):
        for x in range(width):
            if color_of(phase, y, x) == "G":
                green8[y, x] = 8 * i_at(y, x)
                continue
            lh = 2 * i_at(y, x) - i_at(y, x - 2) - i_at(y, x + 2)
            gh = abs(i_at(y, x - 1) - i_at(y, x + 1)) + abs(lh)
            eh = 2 * (i_at(y, x - 1) + i_at(y, x + 1)) + lh
            lv = 2 * i_at(y, x) - i_at(y - 2, x) - i_at(y + 2, x)
            gv = abs(i_at(y - 1, x) - i_at(y + 1, x)) + abs(lv)
            ev = 2 * (i_at(y - 1, x) + i_at(y + 1, x)) + lv
            if gh + t < gv:
                s, h_count = 2 * eh, h_count + 1
            elif gv + t < gh:
                s, v_count = 2 * ev, v_count + 1
            else:
                s = eh + ev
            green8[y, x] = min(32760, max(0, s))
    green = (green8 + 4) >> 3

    def g_at(y, x):
        return int(green[mirror(y, height), mirror(x, width)])

    def d_at(y, x):
        return 8 * i_at(y, x) - int(green8[mirror(y, height), mirror(x, width)])

    def pair(y, x, first, second):
        a, b = (y + first[0], x + first[1]), (y + second[0], x + second[1])
        if abs(d_at(*a) - d_at(*b)) <= 4096:
            return d_at(*a) + d_at(*b), False
        near_a, near_b = abs(g_at(*a) - g_at(y, x)), abs(g_at(*b) - g_at(y, x))
        if near_a < near_b:
            return 2 * d_at(*a), True
        if near_b < near_a:
            return 2 * d_at(*b), True
        return d_at(*a) + d_at(*b), True

    def limit(y, x, value, split, positions):
        if not split:
            return value
        samples = [i_at(y + dy, x + dx) for dy, dx in positions]
        low = (8 * min(samples) + 1 - int(green8[y, x])) >> 1
        high = (8 * max(samples) + 1 - int(green8[y, x])) >> 1
        return min(max(value, low), high)

    cr = np.zeros((height, width), dtype=np.int64)
    cb = np.zeros((height, width), dtype=np.int64)
    for y in range(height):
        for x in range(width):
            color = color_of(phase, y, x)
            if color == "G":
                s, split = pair(y, x, (0, -1), (0, 1))
                row = limit(y, x, (s + 2) >> 2, split, [(0, -1), (0, 1)])
                s, split = pair(y, x, (-1, 0), (1, 0))
                column = limit(y, x, (s + 2) >> 2, split, [(-1, 0), (1, 0)])
                if color_of(phase, y, x + 1) == "R":
                    cr[y, x], cb[y, x] = row, column
                else:
                    cr[y, x], cb[y, x] = column, row
                continue
            d1 = abs(i_at(y - 1, x - 1) - i_at(y + 1, x + 1)) + abs(
                2 * g_at(y, x) - g_at(y - 1, x - 1) - g_at(y + 1, x + 1))
            d2 = abs(i_at(y - 1, x + 1) - i_at(y + 1, x - 1)) + abs(
                2 * g_at(y, x) - g_at(y - 1, x + 1) - g_at(y + 1, x - 1))
            s1, split1 = pair(y, x, (-1, -1), (1, 1))
            s2, split2 = pair(y, x, (-1, 1), (1, -1))
            if d1 + t < d2:
                across, split = (s1 + 2) >> 2, split1
            elif d2 + t < d1:
                across, split = (s2 + 2) >> 2, split2
            else:
                across, split = (s1 + s2 + 4) >> 3, split1 or split2
            across = limit(y, x, across, split, [(-1, -1), (1, 1), (-1, 1), (1, -1)])
            own = (d_at(y, x) + 1) >> 1
            if color == "R":
                cr[y, x], cb[y, x] = own, across
            else:
                cr[y, x], cb[y, x] = across, own

    rgb = np.zeros((height, width, 3), dtype=np.int64)
    for y in range(height):
        for x in range(width):
            gc, crc, cbc = int(green[y, x]), int(cr[y, x]), int(cb[y, x])
            if not cfg["chroma_en"]:
                out_r, out_b = (crc + 2) >> 2, (cbc + 2) >> 2
            else:
                k, f = gc >> 8, gc & 255
                noise = cfg["cnoise"]
                s = max((256 * noise[k] + (noise[k + 1] - noise[k]) * f + 128) >> 8, 16)
                e = s.bit_length() - 1
                r = int(m.rcp(m.norm(s)))
                table = list(cfg["crange"]) + [0]
                sw = sr = sb = 0
                for dy in (-4, -2, 0, 2, 4):
                    for dx in (-4, -2, 0, 2, 4):
                        ty, tx = mirror(y + dy, height), mirror(x + dx, width)
                        tcr, tcb = int(cr[ty, tx]), int(cb[ty, tx])
                        d = abs(tcr - crc) + abs(tcb - cbc)
                        v = (d * r + (1 << (e + 4))) >> (e + 5)
                        if v >= 4096:
                            wr = 0
                        else:
                            k2, f2 = v >> 8, v & 255
                            wr = (256 * table[k2] + (table[k2 + 1] - table[k2]) * f2 + 8) >> 4
                        a, b = sorted((abs(dy) // 2, abs(dx) // 2))
                        w = cfg["csw"][[(0, 0), (0, 1), (1, 1), (0, 2), (1, 2), (2, 2)].index((a, b))] * wr
                        if dy == 0 and dx == 0:
                            w = max(w, 1)
                        sw += w
                        sr += w * tcr
                        sb += w * tcb
                e2 = sw.bit_length() - 1
                q = int(m.rcp(m.norm(sw)))

                def mean(total):
                    magnitude = min(4095, (abs(total) * q + (1 << (e2 + 18))) >> (e2 + 19))
                    return magnitude if total >= 0 else -magnitude

                out_r, out_b = mean(sr), mean(sb)
            rgb[y, x] = [min(4095, max(0, gc + out_r)), gc, min(4095, max(0, gc + out_b))]
    return rgb, h_count, v_count


def random_frames():
    rng = np.random.default_rng(20261)
    for phase in range(4):
        for chroma in (0, 1):
            height, width = (8, 16) if phase % 2 else (10, 20)
            smooth = rng.integers(1500, 2500, size=(height, width))
            raw = np.where(rng.random((height, width)) < 0.3,
                           rng.integers(0, 4096, size=(height, width)), smooth)
            cfg = config(width, height, phase=phase, threshold=int(rng.integers(0, 300)),
                         chroma=chroma, csw=[int(v) for v in rng.integers(0, 256, size=6)],
                         cnoise=[int(v) for v in rng.integers(0, 4096, size=17)],
                         crange=[int(v) for v in rng.integers(0, 256, size=16)])
            res = dm.demosaic(raw, cfg)
            rgb, h_count, v_count = scalar_demosaic(raw, cfg)
            check("random frame phase %d chroma %d" % (phase, chroma), res.rgb, rgb)
            check("random frame statistics phase %d chroma %d" % (phase, chroma),
                  [res.green_h, res.green_v], [h_count, v_count])


# FLOAT MODEL

def float_cases():
    # a flat color comes back exactly in every phase, with the filter on
    for phase in range(4):
        red, blue = dm.site_masks(8, 16, phase)
        raw = np.full((8, 16), 2000, dtype=np.int64)
        raw[red] = 2600
        raw[blue] = 1100
        cfg = config(16, 8, phase=phase, chroma=1, csw=[255] * 6, cnoise=[800] * 17,
                     crange=[255] * 16)
        res = dm.demosaic(raw, cfg)
        rgb = stn_dm_float.demosaic(raw, cfg, res.green_decision, res.diagonal, res.pairs)
        check("float flat color phase %d" % phase,
              [np.ptp(rgb[:, :, c]) for c in range(3)] + [rgb[0, 0, c] for c in range(3)],
              [0.0, 0.0, 0.0, 2600.0, 2000.0, 1100.0])
    # the hand case of the green stage: eH = 1200 and eV = -500 give 300 and the mean 87.5
    raw = np.full((8, 16), 7, dtype=np.int64)
    raw[4, 2:7] = [100, 200, 300, 400, 500]
    raw[2:7, 4] = [1000, 50, 300, 900, 2000]
    decision = np.full((8, 16), -1)
    decision[4, 4] = dm.HORIZONTAL
    check("float green horizontal", stn_dm_float.green_plane(raw, 0, decision)[4, 4], 300.0)
    decision[4, 4] = dm.MEAN
    check("float green mean", stn_dm_float.green_plane(raw, 0, decision)[4, 4], 87.5)
    # a red row G site at the left edge: the mean of D(2, 1) and its mirror D(2, 1) again
    green = np.full((8, 16), 1000.0)
    raw = np.full((8, 16), 1000, dtype=np.int64)
    raw[2, 1] = 1333
    cr, cb = stn_dm_float.red_blue(raw, green, 1, np.full((8, 16), dm.DIAG_MEAN))
    check("float mirrored row mean", cr[2, 0], 333.0)
    # With the same decisions the float G is G8 / 8 exactly, and Cr and Cb differ from the
    # quarters by at most their own rounding of half a quarter
    rng = np.random.default_rng(20262)
    raw = rng.integers(0, 4096, size=(10, 20))
    for phase in range(4):
        res = dm.demosaic(raw, config(20, 10, phase=phase, threshold=100))
        green = stn_dm_float.green_plane(raw, phase, res.green_decision)
        cr, cb = stn_dm_float.red_blue(raw, green, phase, res.diagonal, res.pairs)
        check("float G8 phase %d" % phase, 8 * green, res.green8.astype(np.float64))
        worst = max(np.max(np.abs(4 * cr - res.cr)), np.max(np.abs(4 * cb - res.cb)))
        check("float quarters phase %d" % phase, bool(worst <= 0.5), True)


# REGISTERS AND INGRESS

def register_cases():
    model = dm.DmModel()
    check("reset values", [model.read(a) for a in (dm.REG_ID, dm.REG_CTRL, dm.REG_GEOMETRY,
                                                  dm.REG_THRESHOLD, dm.REG_CNOISE_BASE)],
          [dm.DM_ID_VALUE, 0, 0, 0, 0])
    model.write(dm.REG_GEOMETRY, 0xFFFFFFFF)
    model.write(dm.REG_THRESHOLD, 0xFFFFFFFF)
    model.write(dm.REG_CHROMA_SW1, 0xFFFFFFFF)
    model.write(dm.REG_CRANGE_BASE + 60, 0x1FF)
    model.write(dm.REG_CRANGE_BASE + 64, 0x1FF)      # CRANGE has 16 knots: unmapped
    model.write(dm.REG_ID, 0)
    check("masks", [model.read(a) for a in (dm.REG_GEOMETRY, dm.REG_THRESHOLD,
                                            dm.REG_CHROMA_SW1, dm.REG_CRANGE_BASE + 60,
                                            dm.REG_CRANGE_BASE + 64, dm.REG_ID)],
          [0x1FFF3FFF, 0x3FFF, 0xFFFF, 0xFF, 0, dm.DM_ID_VALUE])
    model.write(dm.REG_CHROMA_SW0, 0x44332211)
    model.write(dm.REG_CHROMA_SW0, 0xAABBCCDD, strobe=0b0101)
    check("strobe", model.read(dm.REG_CHROMA_SW0), 0x44BB22DD)
    check("mapped", [model.regs.mapped(a) for a in (0x01C, 0x050, 0x054, 0x140, 0x144, 0x1BC)],
          [False, True, False, True, False, True])

    # two legal frames of 16 x 8 through the ingress; the second starts without tuser
    model = dm.DmModel({"PIXELS_PER_CLOCK": 4})
    model.write(dm.REG_GEOMETRY, (8 << 16) | 16)
    frame = np.arange(128).reshape(8, 16)
    for y in range(8):
        for beat in range(4):
            model.beat(frame[y, 4 * beat:4 * beat + 4], int(y == 0 and beat == 0), int(beat == 3))
    # second frame: row 2 short by two beats, no tuser
    for y in range(8):
        beats = 2 if y == 2 else 4
        for beat in range(beats):
            model.beat(frame[y, 4 * beat:4 * beat + 4], 0, int(beat == beats - 1))
    model.drain()
    check("frames", [len(model.frames), model.read(dm.REG_FRAME_COUNT)], [2, 2])
    check("frame status", model.read(dm.REG_FRAME_STATUS),
          (1 << dm.ERR_MISSING_SOF) | (1 << dm.ERR_SHORT_LINE))
    check("flagged rows", model.read(dm.REG_STAT_FLAGGED), 8)
    check("short row padding", model.frames[1].image[2, 8:], [0] * 8)
    check("irq status", model.read(dm.REG_IRQ_STATUS), 3)
    model.write(dm.REG_IRQ_STATUS, 1)
    model.write(dm.REG_ERR_STATUS, 1 << dm.ERR_SHORT_LINE)
    check("w1c", [model.read(dm.REG_IRQ_STATUS), model.read(dm.REG_ERR_STATUS)],
          [2, 1 << dm.ERR_MISSING_SOF])
    # the expected stream: 64 beats with tuser on beats 0 and 32 and tlast on every fourth
    beats = [item for item in model.expect if isinstance(item, tuple)]
    check("output framing", [sum(b[1] for b in beats), sum(b[2] for b in beats), len(beats)],
          [2, 16, 64])
    rgb = model.frames[0].result.rgb
    check("output packing", beats[1][0] & ((1 << 36) - 1),
          int(rgb[0, 4, 0]) | (int(rgb[0, 4, 1]) << 12) | (int(rgb[0, 4, 2]) << 24))
    check("cfg width", dm.cfg_layout()[1], 14 + 13 + 2 + 1 + 14 + 6 * 8 + 17 * 12 + 16 * 8)


def main():
    green_cases()
    green_mirror_cases()
    red_blue_cases()
    red_blue_split_cases()
    red_blue_mirror_cases()
    chroma_cases()
    chroma_filter_cases()
    random_frames()
    float_cases()
    register_cases()
    print("dm_selftest: %d passed, %d failed" % (len(CHECKS) - len(FAILURES), len(FAILURES)))
    sys.exit(1 if FAILURES else 0)


if __name__ == "__main__":
    main()
