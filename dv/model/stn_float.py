import numpy as np
from scipy import ndimage

import stn_model as m

KNOTS = np.arange(17.0)

# Same-color taps of the 5x5 filter in its 9x9 footprint, tap 12 at the center.
# SciPy's "mirror" mode reflects about the edge pixel without repeating it, which is
# the edge rule of the filter ("reflect" would repeat the edge pixel).
FOOTPRINT = np.zeros((9, 9), dtype=bool)
FOOTPRINT[::2, ::2] = True
CENTER = 12
EDGE = "mirror"


def sigma(level, noise):
    """Noise sigma in DN, NOISE knots in 8.4 DN every 256 levels"""
    noise = np.asarray(noise, dtype=np.float64) / 16.0
    return np.maximum(np.interp(level, 256.0 * KNOTS, noise), 1.0)


def range_weight(u, range_lut):
    """Range weight at a difference of u sigma, RANGE knots every quarter sigma"""
    return np.interp(4.0 * u, KNOTS, range_lut)


def bilateral(taps, spatial_w, range_lut, noise):
    center = taps[CENTER]
    difference = taps - center
    w = spatial_w * range_weight(np.abs(difference) / sigma(center, noise), range_lut)
    total = w.sum()
    if total <= 0.0:
        return center
    return center + np.dot(w, difference) / total


def spatial_filter(image, cfg):
    image = np.asarray(image, dtype=np.float64)
    if not cfg["spatial_en"]:
        return image.copy()
    tables = tuple(np.asarray(cfg[name], dtype=np.float64) for name in ("spatial_w", "range", "noise"))
    return ndimage.generic_filter(image, bilateral, footprint=FOOTPRINT, mode=EDGE,
                                  extra_arguments=tables)


def alpha(s, ref, cfg):
    """Reference weight, zero past the last MOTION_LUT point (fallback)"""
    u = np.abs(ref - s) / sigma(s, cfg["noise"])
    position = 4.0 * u / (1 << cfg["motion_shift"])
    table = np.append(np.asarray(cfg["motion"], dtype=np.float64), 0.0)
    return np.interp(position, KNOTS, table, right=0.0) / 256.0


def filter_frame(image, cfg, reference=None, dy=None, dx=None, out_flags=None, poisoned=None):
    """Float output of one frame given the 12-bit reference and the vectors of
    the bit-exact model (proxy pixels per block)"""
    s = spatial_filter(image, cfg)
    if not cfg["ref_valid"] or reference is None:
        return s
    height, width = s.shape
    ref = m.compensate(np.asarray(reference), np.asarray(dy), np.asarray(dx)).astype(np.float64)
    a = alpha(s, ref, cfg)
    rows = np.arange(height)
    gate = np.asarray(out_flags, dtype=bool) | np.asarray(poisoned, dtype=bool)[rows // 8]
    a[gate, :] = 0.0
    return s + a * (ref - s)
