import os
import sys

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_hdr_model as hm  # noqa: E402

BOX_KERNEL = np.ones((hm.BOX, hm.BOX))


def interp(knots, index, spacing=256.0):
    """Linear interpolation between knots `spacing` apart, in float"""
    knots = np.asarray(knots, dtype=np.float64)
    return np.interp(index, spacing * np.arange(len(knots)), knots)


def box_sums(plane):
    """Sum over the 6 x 6 box of every quad, per pixel. The box of quad (i, j) is centred
    between pixels (2i, 2j) and (2i + 1, 2j + 1), so the sum is taken at the quad's top-left
    pixel with a kernel whose origin sits one pixel before its centre."""
    total = ndimage.correlate(np.asarray(plane, dtype=np.float64), BOX_KERNEL, mode="mirror",
                              origin=(-1, -1))
    return hm.expand_quads(total[0::2, 0::2])


def flagged_boxes(hg_flag, lg_flag):
    either = np.asarray(hg_flag, dtype=bool) | np.asarray(lg_flag, dtype=bool)
    return hm.expand_quads(hm.box_flags(either)[:, None])[:, :1]


def motion_weight(h, l, hg_flag, lg_flag, cfg):
    """wm per pixel in [0, 1] from the exact linear values"""
    clip = float(cfg["clip"])
    sh = box_sums(np.minimum(h, clip))
    sl = box_sums(np.minimum(l, clip))
    sigma = np.maximum(interp(cfg["noise_lut"], sl * hm.NOISE_INDEX_MUL / 256.0),
                       hm.SIGMA_MIN) / 2.0
    q = np.abs(sh - sl) / sigma
    motion = list(cfg["motion_lut"]) + [0]
    wm = np.where(q >= 4.0, 0.0, interp(motion, 1024.0 * q) / hm.WEIGHT_ONE)
    if not cfg["motion_en"]:
        return np.ones_like(h)
    return np.where(flagged_boxes(hg_flag, lg_flag), 1.0, wm)


def merge_frame(cfg, hg, lg, hg_flag, lg_flag, wm=None):
    """Float output of one pair. wm, when given, is the bit-exact model's per-pixel code."""
    hg = np.asarray(hg, dtype=np.float64)
    lg = np.asarray(lg, dtype=np.float64)
    ratio = cfg["ratio"] / float(1 << hm.R_FRAC)
    h = np.maximum(hg - cfg["black_hg"], 0.0)
    l = np.maximum(lg - cfg["black_lg"], 0.0) * ratio
    if wm is None:
        weight_m = motion_weight(h, l, hg_flag, lg_flag, cfg)
    else:
        weight_m = np.asarray(wm, dtype=np.float64) / hm.WEIGHT_ONE
    ws = interp(list(cfg["sat_lut"]) + [0], hg) / hm.WEIGHT_ONE
    fh = np.asarray(hg_flag, dtype=bool)[:, None]
    fl = np.asarray(lg_flag, dtype=bool)[:, None]
    w = np.where(fl, 1.0, np.where(fh, 0.0, ws * weight_m))
    mode = int(cfg["mode"])
    if mode == hm.MODE_HG:
        out = h
    elif mode == hm.MODE_LG:
        out = l
    else:
        out = l + w * (h - l)
    return np.clip(out, 0.0, float(hm.OUT_MAX))
