import numpy as np

import stn_model as m


def interp(table, position):
    """Linear interpolation of a knot table at a real position, knot k at k"""
    table = np.asarray(table, dtype=np.float64)
    last = len(table) - 1
    position = np.clip(position, 0.0, last)
    k = np.minimum(np.floor(position).astype(np.int64), last - 1)
    f = position - k
    return table[k] + (table[k + 1] - table[k]) * f


def sigma(level, noise):
    return np.maximum(interp(noise, np.asarray(level, dtype=np.float64) / 256.0) / 16.0, 1.0)


def range_weight(u, range_lut):
    position = 4.0 * u
    return np.where(position >= 16.0, float(range_lut[16]), interp(range_lut, position))


def spatial_filter(image, cfg):
    image = np.asarray(image, dtype=np.float64)
    if not cfg["spatial_en"]:
        return image.copy()
    height, width = image.shape
    padded = np.pad(image, 4, mode="reflect")
    s = sigma(image, cfg["noise"])
    sw = np.zeros_like(image)
    st = np.zeros_like(image)
    for i in range(-2, 3):
        for j in range(-2, 3):
            t = padded[4 + 2 * i:4 + 2 * i + height, 4 + 2 * j:4 + 2 * j + width]
            w = cfg["spatial_w"][5 * (i + 2) + (j + 2)] * range_weight(np.abs(t - image) / s, cfg["range"])
            sw += w
            st += w * t
    safe = np.where(sw > 0, sw, 1.0)
    return np.where(sw > 0, st / safe, image)


def alpha(s, ref, cfg):
    u = np.abs(ref - s) / sigma(s, cfg["noise"])
    position = 4.0 * u / (1 << cfg["motion_shift"])
    table = list(cfg["motion"]) + [0]
    return np.where(position >= 16.0, 0.0, interp(table, position) / 256.0)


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
