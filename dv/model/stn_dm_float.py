import os
import sys

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_dm_model as dm  # noqa: E402

# scipy's "mirror" reflects about the edge pixel, as the block does
MODE = "mirror"
PIX_MAX = float(dm.PIX_MAX)

ESTIMATE_H = np.array([[-1.0, 2.0, 2.0, 2.0, -1.0]])   # four times the estimate


def correlate(plane, kernel):
    return ndimage.correlate(np.asarray(plane, dtype=np.float64), kernel, mode=MODE)


def green_plane(raw, phase, decision):
    """Float G with the decisions of the bit-exact model (-1 at G sites)"""
    raw = np.asarray(raw, dtype=np.float64)
    eh = correlate(raw, ESTIMATE_H)
    ev = correlate(raw, ESTIMATE_H.T)
    estimate = np.where(decision == dm.HORIZONTAL, eh / 4,
                        np.where(decision == dm.VERTICAL, ev / 4, (eh + ev) / 8))
    return np.where(decision >= 0, np.clip(estimate, 0.0, PIX_MAX), raw)


def shifted(plane, offset):
    dy, dx = offset
    padded = np.pad(plane, 1, mode="reflect")
    height, width = plane.shape
    return padded[1 + dy:1 + dy + height, 1 + dx:1 + dx + width]


def pair_mean(diff, raw, green, first, second, side):
    """Mean of two differences under a bit-exact pair decision, whether the pair was split
    and the range of its two raw samples"""
    a = shifted(diff, first)
    b = shifted(diff, second)
    mean = np.where(side == dm.PAIR_FIRST, a, np.where(side == dm.PAIR_SECOND, b, (a + b) / 2))
    low = np.minimum(shifted(raw, first), shifted(raw, second))
    high = np.maximum(shifted(raw, first), shifted(raw, second))
    return mean, side != dm.PAIR_NEAR, low, high


def red_blue(raw, green, phase, diagonal, pairs=None):
    """Float Cr and Cb in DN with the diagonal and pair decisions of the bit-exact model"""
    raw = np.asarray(raw, dtype=np.float64)
    height, width = raw.shape
    red, blue = dm.site_masks(height, width, phase)
    if pairs is None:
        pairs = np.zeros((height, width), dtype=np.int64)
    pairs = np.asarray(pairs)
    first_side, second_side = pairs % 4, pairs // 4
    diff = raw - green

    def limit(value, split, low, high):
        return np.where(split, np.clip(value, low - green, high - green), value)

    # row and column
    row_mean, row_split, row_low, row_high = pair_mean(diff, raw, green, (0, -1), (0, 1),
                                                       first_side)
    column_mean, column_split, column_low, column_high = pair_mean(diff, raw, green, (-1, 0),
                                                                   (1, 0), second_side)
    row_mean = limit(row_mean, row_split, row_low, row_high)
    column_mean = limit(column_mean, column_split, column_low, column_high)

    # diagonals
    first, first_split, low1, high1 = pair_mean(diff, raw, green, (-1, -1), (1, 1), first_side)
    second, second_split, low2, high2 = pair_mean(diff, raw, green, (-1, 1), (1, -1),
                                                  second_side)
    across = np.where(diagonal == dm.DIAG_FIRST, first,
                      np.where(diagonal == dm.DIAG_SECOND, second, (first + second) / 2))
    split = np.where(diagonal == dm.DIAG_FIRST, first_split,
                     np.where(diagonal == dm.DIAG_SECOND, second_split, first_split | second_split))
    across = limit(across, split, np.minimum(low1, low2), np.maximum(high1, high2))

    red_row = (np.arange(height) % 2 == dm.RED_SITE[phase][0])[:, None]
    cr = np.where(red, diff, np.where(blue, across, np.where(red_row, row_mean, column_mean)))
    cb = np.where(blue, diff, np.where(red, across, np.where(red_row, column_mean, row_mean)))
    return cr, cb


def interp(knots, index):
    """Linear interpolation between knots 256 apart"""
    knots = np.asarray(knots, dtype=np.float64)
    return np.interp(index, 256.0 * np.arange(len(knots)), knots)


def chroma_filter(green, cr, cb, cfg):
    if not cfg["chroma_en"]:
        return np.clip(green + cr, 0, PIX_MAX), green, np.clip(green + cb, 0, PIX_MAX)
    height, width = green.shape
    pad = 4
    pcr = np.pad(cr, pad, mode="reflect")
    pcb = np.pad(cb, pad, mode="reflect")
    sigma = np.maximum(interp(cfg["cnoise"], green), dm.SIGMA_MIN)
    crange = list(cfg["crange"]) + [0]
    sw = np.zeros_like(green)
    sr = np.zeros_like(green)
    sb = np.zeros_like(green)
    for dy in dm.TAP_STEPS:
        for dx in dm.TAP_STEPS:
            tap_cr = pcr[pad + dy:pad + dy + height, pad + dx:pad + dx + width]
            tap_cb = pcb[pad + dy:pad + dy + height, pad + dx:pad + dx + width]
            d = np.abs(tap_cr - cr) + np.abs(tap_cb - cb)
            v = 1024.0 * d * 16.0 / sigma
            weight = np.where(v >= 4096, 0.0, 16.0 * interp(crange, np.minimum(v, 4095.0)))
            w = cfg["csw"][dm.weight_class(dy, dx)] * weight
            if dy == 0 and dx == 0:
                w = np.maximum(w, 1.0)
            sw += w
            sr += w * tap_cr
            sb += w * tap_cb
    cr_out = np.clip(sr / sw, -PIX_MAX, PIX_MAX)
    cb_out = np.clip(sb / sw, -PIX_MAX, PIX_MAX)
    return np.clip(green + cr_out, 0, PIX_MAX), green, np.clip(green + cb_out, 0, PIX_MAX)


def demosaic(raw, cfg, green_decision, diagonal, pairs=None):
    """(H, W, 3) float RGB of one frame with the given decisions"""
    phase = cfg["phase"]
    green = green_plane(raw, phase, green_decision)
    cr, cb = red_blue(raw, green, phase, diagonal, pairs)
    red, green_out, blue = chroma_filter(green, cr, cb, cfg)
    return np.stack([red, green_out, blue], axis=2)
