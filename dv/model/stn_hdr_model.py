import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_model as m  # noqa: E402
from stn_model import as_int  # noqa: E402

# FORMATS
PIX_MAX = m.PIX_MAX
OUT_MAX = 65535
L_FRAC = 4                       # l is unsigned 16.4
R_FRAC = 16
R_MIN = 1 << R_FRAC
R_MAX = 16 << R_FRAC
CLIP_RESET = 3968
WEIGHT_ONE = 1024                # weights are unsigned 1.10
WEIGHT_HALF = 512
SIGMA_MIN = 16                   # 8.0 DN in halves
Q_LIMIT = 4096                   # four sigma
Q_PRE_SHIFT = 3
NOISE_INDEX_MUL = 7
BOX = 6                          # box footprint, pixels per side
SAT_N = 16
NOISE_N = 17
MOTION_N = 16
NOISE_KNOT_SL = 256.0 * 256.0 / NOISE_INDEX_MUL   # SL between two noise knots
MIN_WIDTH = 16
MIN_HEIGHT = 8

MODE_MERGE = 0
MODE_HG = 1
MODE_LG = 2

# REGISTER MAP
REG_ID = 0x000
REG_CTRL = 0x004
REG_GEOMETRY = 0x008
REG_BLACK_HG = 0x00C
REG_BLACK_LG = 0x010
REG_RATIO = 0x014
REG_CLIP = 0x018
REG_PAIR_WINDOW = 0x01C
REG_IRQ_STATUS = 0x030
REG_IRQ_ENABLE = 0x034
REG_ERR_STATUS = 0x038
REG_STATUS = 0x03C
REG_FRAME_COUNT = 0x040
REG_FRAME_STATUS = 0x044
REG_STAT_LOW_WM = 0x048
REG_STAT_SAT = 0x04C
REG_STAT_FLAGGED = 0x050
REG_SAT_BASE = 0x100
REG_NOISE_BASE = 0x180
REG_MOTION_BASE = 0x200
HDR_ID_VALUE = 0x534E4801

CTRL_MOTION_EN = 1 << 2
FLAGGED_LG_SHIFT = 16

DEFAULT_BUILD = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096, "MAX_HEIGHT": 4096}


# FRAME CONTEXT

def default_cfg():
    """Every context field at its reset value"""
    return {"width": 0, "height": 0, "mode": MODE_MERGE, "motion_en": 0, "black_hg": 0,
            "black_lg": 0, "ratio": R_MIN, "clip": CLIP_RESET, "sat_lut": [0] * SAT_N,
            "noise_lut": [0] * NOISE_N, "motion_lut": [0] * MOTION_N}


def cfg_to_writes(cfg):
    """APB writes (address, data) that program every shadowed register of a context"""
    writes = [
        (REG_CTRL, (int(cfg["mode"]) & 3) | (CTRL_MOTION_EN if cfg["motion_en"] else 0)),
        (REG_GEOMETRY, (int(cfg["height"]) & 0x1FFF) << 16 | (int(cfg["width"]) & 0x3FFF)),
        (REG_BLACK_HG, int(cfg["black_hg"]) & 0xFFF),
        (REG_BLACK_LG, int(cfg["black_lg"]) & 0xFFF),
        (REG_RATIO, int(cfg["ratio"]) & 0x1FFFFF),
        (REG_CLIP, int(cfg["clip"]) & 0xFFF),
    ]
    for base, key, count, mask in ((REG_SAT_BASE, "sat_lut", SAT_N, 0x7FF),
                                   (REG_NOISE_BASE, "noise_lut", NOISE_N, 0xFFF),
                                   (REG_MOTION_BASE, "motion_lut", MOTION_N, 0x7FF)):
        table = list(cfg[key])
        if len(table) != count:
            raise ValueError("%s has %d knots, %d expected" % (key, len(table), count))
        writes.extend((base + 4 * k, int(v) & mask) for k, v in enumerate(table))
    return writes


def ratio_register(ratio):
    """The register value nearest a gain ratio"""
    return int(np.clip(round(ratio * (1 << R_FRAC)), R_MIN, R_MAX))


def geometry_legal(cfg, build=None):
    build = build or DEFAULT_BUILD
    width, height = cfg["width"], cfg["height"]
    return (MIN_WIDTH <= width <= build["MAX_WIDTH"] and width % 4 == 0
            and MIN_HEIGHT <= height <= build.get("MAX_HEIGHT", 4096) and height % 2 == 0)


def ratio_legal(cfg):
    return R_MIN <= cfg["ratio"] <= R_MAX


# ARITHMETIC

def with_zero_knot(table):
    return np.concatenate([as_int(table), np.zeros(1, dtype=np.int64)])


def linearize(hg, lg, cfg):
    """h in DN, the gain product p with 16 fraction bits and l in sixteenths"""
    h = np.maximum(as_int(hg) - int(cfg["black_hg"]), 0)
    g = np.maximum(as_int(lg) - int(cfg["black_lg"]), 0)
    p = g * int(cfg["ratio"])
    l = (p + (1 << 11)) >> 12
    return h, p, l


def mirror_rows(count, pad):
    """Mirrored row (or column) index of every padded position"""
    index = np.arange(-pad, count + pad)
    index = np.abs(index)
    return np.where(index > count - 1, 2 * (count - 1) - index, index)


def box_sums(plane):
    """Sum over the 6 x 6 box of every quad, as an (H/2, W/2) array"""
    plane = as_int(plane)
    height, width = plane.shape
    padded = plane[mirror_rows(height, 2)][:, mirror_rows(width, 2)]
    quads = padded.reshape(height // 2 + 2, 2, width // 2 + 2, 2).sum(axis=(1, 3))
    rows = quads[:-2] + quads[1:-1] + quads[2:]
    return rows[:, :-2] + rows[:, 1:-1] + rows[:, 2:]


def box_flags(flags):
    """Whether any of the six box rows of each quad row is flagged"""
    flags = np.asarray(flags, dtype=bool)
    padded = flags[mirror_rows(len(flags), 2)]
    pairs = padded.reshape(-1, 2).any(axis=1)
    return pairs[:-2] | pairs[1:-1] | pairs[2:]


def noise_index(sl):
    return (NOISE_INDEX_MUL * as_int(sl)) >> 8


def sigma_of(sl, noise_lut):
    return np.maximum(m.lut_interp(noise_lut, noise_index(sl), 8), SIGMA_MIN)


def ratio_q(d, s):
    """q = 1024 d / (s/2) through the reciprocal table, PRE_SHIFT 3"""
    d = as_int(d)
    e = m.msb(s)
    r = m.rcp(m.norm(s))
    shift = e + 3 + Q_PRE_SHIFT
    return (d * r + np.left_shift(1, shift - 1)) >> shift


def motion_lookup(q, motion_lut):
    q = as_int(q)
    inside = m.lut_interp(with_zero_knot(motion_lut), q & 0xFFF, 8)
    return np.where(q >= Q_LIMIT, 0, inside)


def sat_lookup(hg, sat_lut):
    return m.lut_interp(with_zero_knot(sat_lut), as_int(hg), 8)


def expand_quads(plane):
    return np.repeat(np.repeat(plane, 2, axis=0), 2, axis=1)


def motion_weight(h, p, hg_flag, lg_flag, cfg):
    """wm per quad with sigma, q and the box sums, before and after the flag rule"""
    clip = int(cfg["clip"])
    hc = np.minimum(h, clip)
    lc = np.minimum((p + 34816) >> 16, clip)
    sh = box_sums(hc)
    sl = box_sums(lc)
    d = np.abs(sh - sl)
    s = sigma_of(sl, cfg["noise_lut"])
    q = ratio_q(d, s)
    wm0 = motion_lookup(q, cfg["motion_lut"])
    forced = box_flags(np.asarray(hg_flag, dtype=bool) | np.asarray(lg_flag, dtype=bool))
    if not cfg["motion_en"]:
        forced = np.ones_like(forced)
    wm = np.where(forced[:, None], WEIGHT_ONE, wm0)
    return {"sh": sh, "sl": sl, "d": d, "sigma": s, "q": q, "wm0": wm0, "wm": wm}


def blend(h, l, w):
    total = WEIGHT_ONE * l + w * (16 * h - l) + (1 << 13)
    return np.clip(total >> 14, 0, OUT_MAX)


def merge_frame(cfg, hg, lg, hg_flag, lg_flag):
    """Bit-exact output of one pair: out, wm, wsat, stats and the intermediate planes"""
    hg = as_int(hg)
    lg = as_int(lg)
    height, width = hg.shape
    if lg.shape != hg.shape or height % 2 or width % 2:
        raise ValueError("frames of %s and %s" % (hg.shape, lg.shape))
    hg_flag = np.asarray(hg_flag, dtype=bool).reshape(height)
    lg_flag = np.asarray(lg_flag, dtype=bool).reshape(height)

    h, p, l = linearize(hg, lg, cfg)
    motion = motion_weight(h, p, hg_flag, lg_flag, cfg)
    wm = expand_quads(motion["wm"])
    ws = sat_lookup(hg, cfg["sat_lut"])
    w0 = (ws * wm + 512) >> 10
    fh = hg_flag[:, None]
    fl = lg_flag[:, None]
    w = np.where(fl, WEIGHT_ONE, np.where(fh, 0, w0))
    w = np.broadcast_to(w, h.shape)

    mode = int(cfg["mode"])
    if mode == MODE_HG:
        out = h.copy()
    elif mode == MODE_LG:
        out = (l + 8) >> 4
    else:
        out = blend(h, l, w)

    stats = {"low_wm": int(np.sum(wm < WEIGHT_HALF)), "sat": int(np.sum(ws == 0)),
             "flagged_hg": int(hg_flag.sum()), "flagged_lg": int(lg_flag.sum())}
    result = {"out": as_int(out), "wm": as_int(wm), "wsat": as_int(ws), "w": as_int(w),
              "h": h, "l": l, "stats": stats}
    for key in ("sigma", "q", "sh", "sl"):
        result[key] = expand_quads(motion[key])
    return result


# TABLES AND THE SENSOR

def sat_knots(knee=3072, zero=3840):
    """wsat at HG raw level 256k: one up to the knee, falling linearly to zero"""
    levels = 256.0 * np.arange(SAT_N)
    weight = np.clip((zero - levels) / float(zero - knee), 0.0, 1.0)
    return [int(round(WEIGHT_ONE * v)) for v in weight]


def motion_knots(flat=3.0, zero=4.0):
    """wm at q = k/4 sigma: one up to flat, zero from zero"""
    q = np.arange(MOTION_N) / 4.0
    weight = np.clip((zero - q) / (zero - flat), 0.0, 1.0)
    return [int(round(WEIGHT_ONE * v)) for v in weight]


class Sensor:
    """Dual-gain sensor: HG gives one DN per electron and LG 1/R, each stream has Poisson shot
    noise of its own and Gaussian read noise in its own DN, and both have a black level"""

    def __init__(self, ratio=4.0, read_hg=2.0, read_lg=2.0, black_hg=64, black_lg=64):
        self.ratio = float(ratio)
        self.read_hg = read_hg
        self.read_lg = read_lg
        self.black_hg = black_hg
        self.black_lg = black_lg

    def sigma_hg(self, level):
        """Deviation of HG in DN at a signal of `level` electrons"""
        return np.sqrt(np.maximum(level, 0.0) + self.read_hg ** 2)

    def sigma_lg(self, level):
        """Deviation of LG in its own DN"""
        return np.sqrt(np.maximum(level, 0.0) / self.ratio ** 2 + self.read_lg ** 2)

    def sigma_lg_scaled(self, level):
        return self.ratio * self.sigma_lg(level)

    def capture(self, scene, rng, noise=True, lg_scene=None):
        """Raw HG and LG frames of a scene in electrons (HG DN above black). lg_scene, when
        given, is what LG sees, for a scene that moves between the two captures."""
        scene = np.maximum(np.asarray(scene, dtype=np.float64), 0.0)
        late = scene if lg_scene is None else np.maximum(np.asarray(lg_scene, dtype=np.float64), 0.0)
        if noise:
            hg = rng.poisson(scene) + rng.standard_normal(scene.shape) * self.read_hg
            lg = rng.poisson(late) / self.ratio + rng.standard_normal(late.shape) * self.read_lg
        else:
            hg = scene
            lg = late / self.ratio
        hg = np.clip(np.round(hg + self.black_hg), 0, PIX_MAX)
        lg = np.clip(np.round(lg + self.black_lg), 0, PIX_MAX)
        return hg.astype(np.int64), lg.astype(np.int64)

    def noise_knots(self, clip=CLIP_RESET):
        """Twice the deviation of SH - SL of a static flat scene at each knot, in halves of a DN.
        Above CLIP both clipped pixels are constant and add no noise."""
        level = NOISE_KNOT_SL * np.arange(NOISE_N) / (BOX * BOX)
        below = level < clip
        sigma_h = np.where(below, self.sigma_hg(level), 0.0)
        sigma_l = np.where(below, self.sigma_lg_scaled(level), 0.0)
        deviation = BOX * np.hypot(sigma_h, sigma_l)
        return [int(min(4095, round(2 * v))) for v in deviation]

    def registers(self):
        """Merge settings for this sensor with the default tables, geometry left out"""
        return {"mode": MODE_MERGE, "motion_en": 1, "black_hg": self.black_hg,
                "black_lg": self.black_lg, "ratio": ratio_register(self.ratio),
                "sat_lut": sat_knots(), "noise_lut": self.noise_knots(),
                "motion_lut": motion_knots()}

    def cfg(self, **fields):
        cfg = default_cfg()
        cfg.update(self.registers())
        cfg.update(fields)
        return cfg
