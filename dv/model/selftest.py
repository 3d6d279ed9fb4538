#!/usr/bin/env python3
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import stn_float  # noqa: E402
import stn_model as m  # noqa: E402
from scenario import Scenes, default_profile  # noqa: E402

RESULTS = {"passed": 0, "failed": 0}


def check(name, got, want):
    got_list = np.asarray(got).tolist()
    want_list = np.asarray(want).tolist()
    if got_list == want_list:
        RESULTS["passed"] += 1
    else:
        RESULTS["failed"] += 1
        print("FAIL %s: got %s, want %s" % (name, got_list, want_list))


def profile_cfg(**changes):
    cfg = m.default_cfg()
    cfg.update(default_profile())
    cfg.update(changes)
    return cfg


# RECIPROCAL AND RATIO

def test_reciprocal():
    check("T[0]", m.RCP_T[0], 131072)
    check("T[1]", m.RCP_T[1], 130056)
    check("T[64]", m.RCP_T[64], 87381)
    check("T[128]", m.RCP_T[128], 65536)
    check("RCP(2^15)", m.rcp(1 << 15), 131072)
    check("RCP(0xC000)", m.rcp(0xC000), 87381)
    check("RCP(0xFFFF)", m.rcp(0xFFFF), 65537)
    check("NORM(1)", m.norm(1), 1 << 15)
    check("NORM(3)", m.norm(3), 0xC000)
    check("NORM(2^20)", m.norm(1 << 20), 1 << 15)
    check("NORM(0x1FFFFF)", m.norm(0x1FFFFF), 0xFFFF)
    check("msb", m.msb([1, 2, 3, 16, 1 << 36]), [0, 1, 1, 4, 36])
    check("RATIO(1,16)", m.ratio(1, 16), 1024)
    check("RATIO(0,16)", m.ratio(0, 16), 0)
    check("RATIO(16,256)", m.ratio(16, 256), 1024)
    check("RATIO(3,48)", m.ratio(3, 48), 1024)
    check("RATIO(4095,16)", m.ratio(4095, 16), 4095 * 1024)


# LOOKUP TABLES

def test_tables():
    zero = [0] * 17
    check("sigma clamp", m.sigma([0, 2048, 4095], zero), [16, 16, 16])
    knots = [100, 200] + [0] * 15
    check("sigma at knot", m.sigma(0, knots), 100)
    check("sigma half way", m.sigma(128, knots), 150)
    check("sigma f=255", m.sigma(255, knots), 200)
    falling = [0, 0, 0, 300, 100] + [0] * 12
    check("sigma falling", m.sigma(3 * 256 + 64, falling), 250)
    check("sigma top", m.sigma(4095, [0] * 15 + [160, 320]), 319)
    rng_lut = [255, 0] + [0] * 14 + [7]
    check("range at 0", m.range_weight(0, rng_lut), 4080)
    check("range half way", m.range_weight(128, rng_lut), 2040)
    check("range saturated", m.range_weight([4096, 1 << 20], rng_lut), [112, 112])
    check("range just below", m.range_weight(4095, rng_lut), (256 * 0 + 7 * 255 + 8) >> 4)
    motion = [128] * 16
    check("alpha flat", m.alpha_of(0, motion), 2048)
    check("alpha ramps to zero", m.alpha_of(15 * 4096 + 2048, [100] * 16), 800)
    check("alpha keeps four fraction bits", m.alpha_of(15 * 4096 + 3200, [25] * 16), 88)
    check("alpha uses the index fraction", m.alpha_of(15 * 4096 + 3201, [25] * 16), 87)
    check("alpha before fallback", m.alpha_of(65535, motion), 1)
    check("alpha fallback", m.alpha_of([65536, 1 << 26], motion), [0, 0])


# SPATIAL FILTER AND BLEND

def test_spatial():
    cfg = profile_cfg()
    for level in (0, 1, 100, 2047, 4094, 4095):
        out = m.spatial_filter(np.full((8, 16), level), cfg)
        check("flat %d" % level, np.unique(m.rounded(out)), [level])
        check("flat %d in 12.4" % level, bool((np.abs(out - 16 * level) <= 1).all()), True)
    rng = np.random.default_rng(5)
    for trial in range(20):
        cfg = profile_cfg(spatial_w=list(rng.integers(0, 256, 25)),
                          noise=list(rng.integers(0, 4096, 17)), range=list(rng.integers(1, 256, 17)))
        level = int(rng.integers(4096))
        out = m.spatial_filter(np.full((8, 16), level), cfg)
        check("flat random context %d" % trial, np.unique(m.rounded(out)), [level])
    image = rng.integers(0, 4096, (8, 16))
    check("spatial off", m.spatial_filter(image, profile_cfg(spatial_en=0)), 16 * image)
    check("no weights", m.spatial_filter(image, profile_cfg(spatial_w=[0] * 25)), 16 * image)
    check("mean in 12.4", m.weighted_mean(2001, 2, 7), 16008)
    check("mean rounds half up", m.rounded(m.weighted_mean(2001, 2, 7)), 1001)
    check("mean truncates", m.weighted_mean(7, 3, 0), 37)
    check("mean clamps", m.weighted_mean(4096 * 3, 3, 7), 65520)
    check("mean without weight", m.weighted_mean(0, 0, 7), 112)
    # a single center tap keeps the center
    only_center = [0] * 25
    only_center[12] = 200
    check("center tap", m.rounded(m.spatial_filter(image, profile_cfg(spatial_w=only_center))), image)


def rounded_mean(st, sw):
    """Weighted mean rounded to 12 bits, as the filter gave it before the 12.4 output"""
    out = []
    for total, weight in zip(st, sw):
        e = int(weight).bit_length() - 1
        r = int(m.rcp(m.norm(int(weight))))
        out.append(min(4095, (int(total) * r + (1 << (e + 16))) >> (e + 17)))
    return out


def test_rounded_identity():
    rng = np.random.default_rng(21)
    sw = rng.integers(1, 1 << 25, 20000)
    mean = rng.integers(0, 4096 * 16, sw.size)
    st = np.minimum((sw * mean) // 16 + rng.integers(-4, 5, sw.size), (1 << 37) - 1)
    st = np.maximum(st, 0)
    check("rounded 12.4 is the rounded mean", m.rounded(m.weighted_mean(st, sw, 0)),
          rounded_mean(st, sw))
    cfg = profile_cfg()
    image = rng.integers(0, 4096, (16, 32))
    s = m.spatial_filter(image, cfg)
    out, _ = m.blend(s, image, cfg, np.ones(image.shape, dtype=bool))
    check("gated blend is the rounded filter", out, m.rounded(s))


def test_sigma16():
    knots = [100, 200] + [0] * 15
    check("sigma16 at knot", m.sigma16(0, knots), 1600)
    check("sigma16 half way", m.sigma16(2048, knots), 2400)
    check("sigma16 keeps fraction", m.sigma16(1, knots), (409600 + 100 + 128) >> 8)
    check("sigma16 top", m.sigma16(65520, [0] * 15 + [160, 320]), (4096 * 160 + 160 * 4080 + 128) >> 8)
    falling = [0, 0, 0, 300, 100] + [0] * 12
    check("sigma16 falling", m.sigma16(3 * 4096 + 1024, falling), 4000)
    rng = np.random.default_rng(23)
    for trial in range(10):
        noise = rng.integers(0, 4096, 17)
        level = rng.integers(0, 65521, 2000)
        exact = np.interp(level / 16.0, 256.0 * np.arange(17), noise.astype(np.float64)) * 16
        check("sigma16 within half an LSB %d" % trial,
              bool((np.abs(m.sigma16(level, noise) - exact) <= 0.5).all()), True)


def test_motion_index():
    # 1 DN apart at sigma 1 DN is 16 * 1024, less the half step of the centered S
    check("index at sigma 1", m.motion_index(16 * 1000, 1001, [16] * 17), 16 * (1024 - 32))
    check("index above", m.motion_index(16 * 1000 + 15, 1000, [16] * 17), 16 * (15 * 64 + 32))
    check("sigma clamps to 1 DN", m.motion_index(16 * 1000, 1001, [0] * 17), 16 * (1024 - 32))
    # sigma 3 DN: r = RCP(0xC000) = 87381, e = 9
    check("index at sigma 3", m.motion_index(16 * 1000, 1003, [48] * 17),
          (95 * 87381 + 256) >> 9)
    rng = np.random.default_rng(25)
    for trial in range(10):
        noise = rng.integers(16, 4096, 17)
        s = rng.integers(0, 65521, 5000)
        ref = rng.integers(0, 4096, s.size)
        sig = np.maximum(m.sigma16(s, noise), 256) / 256.0
        want = 16 * 1024 * np.abs(ref - (s + 0.5) / 16.0) / sig
        got = m.motion_index(s, ref, noise)
        check("index close to the ratio %d" % trial,
              bool((np.abs(got - want) <= 0.5 + 3e-5 * want).all()), True)


def test_blend():
    cfg = profile_cfg(motion=[128] * 16, motion_shift=7, noise=[4095] * 17)
    no_gate = np.zeros(2, dtype=bool)
    out, fallback = m.blend([16000, 32000], [2000, 1000], cfg, no_gate)
    check("blend toward reference", out, [1500, 1500])
    check("no fallback", fallback, [False, False])
    out, _ = m.blend([16000, 32000], [2000, 1000], cfg, np.ones(2, dtype=bool))
    check("gated blend", out, [1000, 2000])
    out, _ = m.blend([16007, 16008], [0, 0], profile_cfg(motion=[0] * 16), no_gate)
    check("zero alpha rounds S", out, [1000, 1001])
    cfg = profile_cfg(motion=[200] * 16, motion_shift=0, noise=[16] * 17)
    out, fallback = m.blend([0, 0], [4095, 3], cfg, no_gate)
    check("fallback keeps S", out[0], 0)
    check("fallback flagged", fallback, [True, False])
    # Sc = 1, d = 95, v = 48640, alpha = 3200
    check("small difference blends", out[1], (4096 + 3200 * 95 + (1 << 16)) >> 17)
    check("small difference value", out[1], 2)

    rng = np.random.default_rng(27)
    for trial in range(10):
        cfg = profile_cfg(motion=list(rng.integers(0, 256, 16)), motion_shift=int(rng.integers(8)),
                          noise=list(rng.integers(0, 4096, 17)))
        s = rng.integers(0, 65521, 5000)
        ref = rng.integers(0, 4096, s.size)
        out, _ = m.blend(s, ref, cfg, np.zeros(s.size, dtype=bool))
        low = np.minimum(m.rounded(s), ref)
        high = np.maximum(m.rounded(s), ref)
        check("output between S and ref %d" % trial, bool(((out >= low) & (out <= high)).all()), True)


# MOTION SEARCH

def test_search():
    cand = m.candidates(1)
    sads = np.full((9, 1, 1), 50)
    excluded = np.zeros((9, 1, 1), dtype=bool)
    sads[2] = sads[6] = 10
    dy, dx, best = m.choose_vector(sads, excluded, cand, 0, False)
    check("first minimum in raster order", [dy[0, 0], dx[0, 0], best[0, 0]], [-1, 1, 10])
    excluded[2] = True
    dy, dx, best = m.choose_vector(sads, excluded, cand, 0, False)
    check("excluded minimum skipped", [dy[0, 0], dx[0, 0]], [1, -1])
    dy, dx, best = m.choose_vector(sads, excluded, cand, 40, False)
    check("bias keeps zero", [dy[0, 0], dx[0, 0], best[0, 0]], [0, 0, 50])
    dy, dx, best = m.choose_vector(sads, excluded, cand, 39, False)
    check("bias just below", [dy[0, 0], dx[0, 0]], [1, -1])
    dy, dx, best = m.choose_vector(sads, excluded, cand, 0, True)
    check("forced zero", [dy[0, 0], dx[0, 0], best[0, 0]], [0, 0, 50])
    sads[:] = 50
    dy, dx, best = m.choose_vector(sads, np.zeros((9, 1, 1), bool), cand, 0, False)
    check("tie with zero keeps zero", [dy[0, 0], dx[0, 0]], [0, 0])

    texture = Scenes(np.random.default_rng(3)).texture(48, 64, amplitude=1500, smooth=1)
    current = texture[8:40, 8:56]
    reference = texture[8 + 2:40 + 2, 8 - 4:56 - 4]
    dy, dx, best = m.motion_search(current, reference, 2, 0, False)
    check("translation found", [dy[1:-1, 1:-1].ravel().tolist().count(-1),
                                dx[1:-1, 1:-1].ravel().tolist().count(2)], [2 * 4, 2 * 4])
    check("exact match has zero SAD", best[1:-1, 1:-1], np.zeros((2, 4)))
    check("top row cannot look up", bool((dy[0] >= 0).all()), True)

    # 16x16 frame: proxy 8x8, blocks 2x2; block (0, 0) cannot use negative offsets
    rows, cols = m.block_grid(16, 16)
    check("block grid", [rows, cols], [2, 2])
    check("partial block grid", list(m.block_grid(10, 20)), [2, 3])


# ROWS, FLAGS AND MEMORY

def test_rows():
    flags = np.zeros(16, dtype=bool)
    flags[5] = True
    check("footprint", np.nonzero(m.flag_footprint(flags))[0], list(range(1, 10)))
    flags[:] = False
    flags[0] = flags[15] = True
    check("footprint at edges", np.nonzero(m.flag_footprint(flags))[0],
          [0, 1, 2, 3, 4, 11, 12, 13, 14, 15])
    bad = np.zeros(32, dtype=bool)
    bad[13] = True
    check("poison R=2", np.nonzero(m.poisoned_block_rows(bad, 2))[0], [1, 2])
    check("poison R=1", np.nonzero(m.poisoned_block_rows(bad, 1))[0], [1])
    bad = np.zeros(48, dtype=bool)
    bad[47] = True
    check("poison last row", np.nonzero(m.poisoned_block_rows(bad, 2))[0], [5])
    bad[:] = False
    bad[0:5] = True
    check("poison top rows", np.nonzero(m.poisoned_block_rows(bad, 2))[0], [0, 1])

    check("stride", [m.stride_beats(w) for w in (16, 20, 64, 3840, 4160)], [2, 2, 6, 360, 390])
    image = np.arange(1, 17)[None, :]
    beats = m.pack_rows(image)
    first = m.beat_value(beats[0, 0])
    check("pixel 0 in bits 11:0", first & 0xFFF, 1)
    check("pixel 1 in bits 23:12", (first >> 12) & 0xFFF, 2)
    check("pixel 10 straddles", ((first >> 120) | (m.beat_value(beats[0, 1]) << 8)) & 0xFFF, 11)
    check("zero pad", m.beat_value(beats[0, 1]) >> 64, 0)
    rng = np.random.default_rng(9)
    image = rng.integers(0, 4096, (3, 20))
    check("pack round trip", m.unpack_rows(m.pack_rows(image), 20), image)


# INGRESS AND FRAMES

def small_model(width=16, height=8):
    model = m.TnrModel({"PIXELS_PER_CLOCK": 4})
    model.write(m.REG_GEOMETRY, (height << 16) | width)
    return model


def send(model, image, tuser=True, short=None, long=None, stop=None):
    height, width = image.shape
    for y in range(height):
        count = width // 4
        if stop is not None and y == stop[0]:
            count = stop[1]
        elif short and y in short:
            count = short[y]
        for b in range(count):
            last = b == count - 1
            tlast = last and not (long and y in long) and not (stop and y == stop[0])
            model.beat(image[y, 4 * b:4 * b + 4], int(tuser and y == 0 and b == 0), int(tlast))
        if long and y in long:
            for b in range(long[y]):
                model.beat([1, 2, 3, 4], 0, int(b == long[y] - 1))
        if stop is not None and y == stop[0]:
            return


def test_ingress():
    image = np.arange(128).reshape(8, 16) + 100
    model = small_model()
    send(model, image, short={2: 2})
    frame = model.frames[0]
    want = image.copy()
    want[2, 8:] = 0
    check("short line padded", frame.image, want)
    check("short line flagged", np.nonzero(frame.flags)[0], [2])
    check("short line status", model.regs.frame_status, 1 << m.ERR_SHORT_LINE)

    model = small_model()
    send(model, image, long={3: 2})
    check("long line cut", model.frames[0].image, image)
    check("long line flagged", np.nonzero(model.frames[0].flags)[0], [3])
    check("long line status", model.regs.err_status, 1 << m.ERR_LONG_LINE)

    model = small_model()
    send(model, image, long={7: 0})
    model.beat([9, 9, 9, 9], 0, 0)
    send(model, image)
    check("tuser ends a discard", len(model.frames), 2)
    check("frame after discard", model.frames[1].image, image)

    model = small_model()
    send(model, image)
    send(model, image, tuser=False)
    check("missing start", model.frames[1].cfg["missing_sof"], 1)
    check("missing start flags", bool(model.frames[1].flags.all()), True)
    check("missing start not blended", model.frames[1].cfg["ref_valid"], 0)

    model = small_model()
    send(model, image, stop=(5, 2))
    send(model, image)
    want = image.copy()
    want[5, 8:] = 0
    want[6:] = 0
    check("early start pads", model.frames[0].image, want)
    check("early start flags", np.nonzero(model.frames[0].flags)[0], [5, 6, 7])
    check("early start status", model.frames[0].status, 1 << m.ERR_EARLY_SOF)
    check("next frame blended", model.frames[1].cfg["ref_valid"], 1)

    model = small_model()
    model.write(m.REG_GEOMETRY, (8 << 16) | 18)
    send(model, image)
    model.write(m.REG_GEOMETRY, (8 << 16) | 16)
    send(model, image)
    send(model, image)
    check("illegal frame dropped", len(model.frames), 2)
    check("config error", model.regs.err_status, 1 << m.ERR_CONFIG)
    check("after a drop", [f.cfg["ref_present"] for f in model.frames], [0, 1])
    check("after a drop not blended", model.frames[0].cfg["ref_valid"], 0)


def test_registers():
    regs = m.Registers(32)
    check("ID", regs.read(m.REG_ID), 0x534E5401)
    check("CTRL reset", regs.read(m.REG_CTRL), 3)
    check("unmapped", regs.read(0x028), 0)
    regs.write(m.REG_CTRL, 0xF)
    regs.snapshot()
    check("scene cut clears", regs.read(m.REG_CTRL), 7)
    regs.write(m.REG_ID, 0)
    check("read-only ID", regs.read(m.REG_ID), 0x534E5401)
    regs.error(m.ERR_WRITE)
    check("error sets IRQ", [regs.read(m.REG_ERR_STATUS), regs.read(m.REG_IRQ_STATUS)], [0x20, 2])
    regs.write(m.REG_ERR_STATUS, 0x20)
    check("write one to clear", regs.read(m.REG_ERR_STATUS), 0)
    regs.sad_sum = (3 << 32) + 10
    regs.sad_count = 1 << 16
    check("sum high", regs.read(m.REG_STAT_SAD_HI), 3)
    check("mean", regs.read(m.REG_STAT_SAD_MEAN), 3 << 16)


def include_params(addr_width=32):
    """Localparams of the shared include, for the default build"""
    values = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096, "MAX_HEIGHT": 4096,
              "SEARCH_RANGE": 2, "MAX_READS": 8, "ADDR_WIDTH": addr_width}
    text = ""
    for name in ("stn_consts.vh", "stn_defs.vh"):
        with open(os.path.join(HERE, "..", "..", "rtl", "include", name)) as handle:
            text += handle.read()
    for name, expr in re.findall(r"localparam\s+(\w+)\s*=\s*([^;]+);", text):
        expr = re.sub(r"(\d+)'[hH]([0-9A-Fa-f_]+)", lambda g: str(int(g.group(2).replace("_", ""), 16)), expr)
        expr = re.sub(r"(\d+)'[bB]([01_]+)", lambda g: str(int(g.group(2).replace("_", ""), 2)), expr)
        expr = re.sub(r"(\d+)'[dD](\d+)", r"\2", expr)
        expr = expr.replace("$clog2", "clog2").replace("/", "//")
        values[name] = eval(expr, {"clog2": lambda v: max(0, (int(v) - 1).bit_length())}, values)
    return values


def test_include():
    params = include_params()
    layout, width = m.cfg_layout(32)
    lsb = {name: start for name, start, _ in layout}
    check("CFG_W", width, params["CFG_W"])
    for name, key in [("height", "CFG_HEIGHT_LSB"), ("spatial_en", "CFG_SPATIAL_EN"),
                      ("scene_cut", "CFG_SCENE_CUT"), ("zero_bias", "CFG_BIAS_LSB"),
                      ("ref_present", "CFG_REF_PRESENT"), ("ref_valid", "CFG_REF_VALID"),
                      ("missing_sof", "CFG_MISSING_SOF"), ("base0", "CFG_BASE0_LSB"),
                      ("base1", "CFG_BASE1_LSB"), ("spatial_w", "CFG_SPATIAL_LSB"),
                      ("noise", "CFG_NOISE_LSB"), ("range", "CFG_RANGE_LSB"),
                      ("motion", "CFG_MOTION_LSB")]:
        check("layout " + name, lsb[name], params[key])
    check("CFG_W at 40 bits", m.cfg_width(40), include_params(40)["CFG_W"])
    for name in ["REG_CTRL", "REG_GEOMETRY", "REG_IRQ_STATUS", "REG_STATUS", "REG_STAT_SAD_MEAN",
                 "REG_SPATIAL_BASE", "REG_NOISE_BASE", "REG_RANGE_BASE", "REG_MOTION_BASE",
                 "STN_ID_VALUE", "ERR_CONFIG", "FST_BLENDED", "LINE_DELAY", "SIGMA_MIN"]:
        check(name, getattr(m, name), params[name])


def test_float():
    cfg = profile_cfg()
    rng = np.random.default_rng(11)
    image = rng.integers(1000, 3000, (16, 32))
    exact = m.spatial_filter(image, cfg) / 16.0
    real = stn_float.spatial_filter(image, cfg)
    check("float close to exact", bool(np.abs(exact - real).max() <= 2), True)
    check("float flat", np.unique(stn_float.spatial_filter(np.full((8, 16), 700), cfg)), [700.0])


def test_float_footprint():
    from scipy import ndimage
    rng = np.random.default_rng(13)
    image = rng.integers(0, 4096, (8, 12))
    height, width = image.shape
    corner = np.arange(4)

    # taps against my(v) = -v at the top-left corner and the bit-exact padding everywhere
    padded = np.pad(image, 4, mode="reflect")
    for index in range(25):
        i, j = index // 5 - 2, index % 5 - 2
        tap = ndimage.generic_filter(image, lambda values, k=index: values[k],
                                     footprint=stn_float.FOOTPRINT, mode=stn_float.EDGE)
        mirrored = image[np.abs(corner[:, None] + 2 * i), np.abs(corner[None, :] + 2 * j)]
        check("footprint tap %d" % index, tap[:4, :4], mirrored)
        check("footprint tap %d as bit-exact" % index, tap,
              padded[4 + 2 * i:4 + 2 * i + height, 4 + 2 * j:4 + 2 * j + width])


def test_unit_window():
    import unit_vectors
    rng = np.random.default_rng(12)
    cfg = profile_cfg()
    image = rng.integers(0, 4096, (10, 24))
    full = m.spatial_filter(image, cfg)
    padded = np.pad(image, 4, mode="reflect")
    for y, x0 in [(0, 0), (4, 8), (9, 20)]:
        window = np.array([[padded[4 + y - 4 + 2 * a, 4 + x0 - 4 + b] for b in range(12)]
                           for a in range(5)])
        check("window at %d,%d" % (y, x0), unit_vectors.snr_expected(window, cfg, 4),
              full[y, x0:x0 + 4])


def main():
    for test in (test_reciprocal, test_tables, test_spatial, test_rounded_identity, test_sigma16,
                 test_motion_index, test_blend, test_search, test_rows,
                 test_ingress, test_registers, test_include, test_float, test_float_footprint,
                 test_unit_window):
        test()
    print("%d passed, %d failed" % (RESULTS["passed"], RESULTS["failed"]))
    sys.exit(1 if RESULTS["failed"] else 0)


if __name__ == "__main__":
    main()
