import os
import sys

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_ltm_model as lm  # noqa: E402

STOP = float(lm.STOP)
BINOMIAL = np.array(lm.REDUCE_TAPS, dtype=np.float64) / 16.0
GP_LOW = lm.GP_MIN / STOP
GP_HIGH = lm.GP_MAX / STOP


def luma_log(image, cfg, pad_start=None):
    """Exact log2 of the quad luma in stops above 1 DN, with the padded-quad rule"""
    p = np.asarray(image, dtype=np.float64)
    y = (cfg["w00"] * p[0::2, 0::2] + cfg["w01"] * p[0::2, 1::2]
         + cfg["w10"] * p[1::2, 0::2] + cfg["w11"] * p[1::2, 1::2])
    y = np.maximum(np.minimum(y, float(lm.Y_MAX)) / 256.0, 1.0)
    height, width = p.shape
    return lm.substitute(np.log2(y), lm.padded_quads(pad_start, height, width)).astype(np.float64)


def reduce(level):
    # scipy's "mirror" reflects about the edge sample, as mir() does
    smooth = ndimage.correlate1d(level, BINOMIAL, axis=0, mode="mirror")
    smooth = ndimage.correlate1d(smooth, BINOMIAL, axis=1, mode="mirror")
    return smooth[0::2, 0::2]


def expand_axis(plane, axis, fine):
    padded = np.pad(plane, [(1, 1) if a == axis else (0, 0) for a in range(plane.ndim)],
                    mode="reflect")
    centre = np.take(padded, np.arange(1, plane.shape[axis] + 1), axis=axis)
    before = np.take(padded, np.arange(0, plane.shape[axis]), axis=axis)
    after = np.take(padded, np.arange(2, plane.shape[axis] + 2), axis=axis)
    even = (before + 6.0 * centre + after) / 8.0
    odd = (centre + after) / 2.0
    shape = list(plane.shape)
    shape[axis] = 2 * plane.shape[axis]
    out = np.empty(shape)
    index = [slice(None)] * plane.ndim
    index[axis] = slice(0, None, 2)
    out[tuple(index)] = even
    index[axis] = slice(1, None, 2)
    out[tuple(index)] = odd
    return np.take(out, np.arange(fine), axis=axis)


def expand(coarse, shape):
    return expand_axis(expand_axis(coarse, 0, shape[0]), 1, shape[1])


def tone(g3, knots):
    knots = np.asarray(knots, dtype=np.float64) / STOP
    return np.interp(g3, 0.5 * np.arange(lm.TONE_N), knots)


def detail_remap(lap, knots):
    """F of |L| in stops, the last segment continued beyond 4 stops"""
    knots = np.asarray(knots, dtype=np.float64) / STOP
    x = np.abs(lap)
    inside = np.interp(x, 0.25 * np.arange(lm.DETAIL_N), knots)
    slope = 4.0 * (knots[-1] - knots[-2])
    beyond = knots[-1] + slope * (x - 4.0)
    f = np.clip(np.where(x > 4.0, beyond, inside), 0.0, lm.F_MAX / STOP)
    return np.sign(lap) * f


def process_frame(image, cfg, pad_start=None):
    """Real-valued pyramid, curves and gain; the output is clamped to 0..4095 but not rounded"""
    levels = [luma_log(image, cfg, pad_start)]
    for _ in range(lm.LEVELS):
        levels.append(reduce(levels[-1]))
    collapsed = tone(levels[-1], cfg["tone"])
    for k in range(lm.LEVELS - 1, -1, -1):
        shape = levels[k].shape
        lap = levels[k] - expand(levels[k + 1], shape)
        collapsed = np.clip(expand(collapsed, shape) + detail_remap(lap, cfg["detail%d" % k]),
                            GP_LOW, GP_HIGH)
    d = collapsed - levels[0]
    g = np.minimum(np.maximum(d, cfg["gain_min"] / STOP), cfg["gain_max"] / STOP)
    gain = np.repeat(np.repeat(np.exp2(g), 2, axis=0), 2, axis=1)
    out = np.clip(np.asarray(image, dtype=np.float64) * gain, 0.0, float(lm.OUT_MAX))
    return {"out": out, "g0": levels[0], "levels": levels, "g": g}


def run(frames, regs_per_frame, params=None):
    """Float outputs of well-formed frames with their contexts (params may give pad_start)"""
    params = params or {}
    outputs = []
    cfg = lm.default_cfg()
    for index, (image, regs) in enumerate(zip(frames, regs_per_frame)):
        if regs is not None:
            cfg = regs
        pad_start = lm.per_frame(params.get("pad_start"), index, len(frames))
        outputs.append(process_frame(image, cfg, pad_start)["out"])
    return outputs
