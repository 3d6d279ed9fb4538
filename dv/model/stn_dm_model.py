import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_model as m  # noqa: E402
from stn_model import as_int  # noqa: E402

# SIZES AND REGISTER MAP
PIX_MAX = m.PIX_MAX
G8_MAX = 8 * PIX_MAX             # green in eighths of a DN
DIFF_MIN = -(1 << 14)            # color differences in quarters of a DN
CDIST_SHIFT = 2                  # fraction bits of the chroma distance
GRAD_W = 14
CSW_N = 6
CNOISE_N = 17
CRANGE_N = 16
SIGMA_MIN = 16
TAP_STEPS = (-4, -2, 0, 2, 4)
MAX_HALF = 4                     # green 2 + red and blue 1 + chroma 4 rows, less the overlap
INPUT_AHEAD = 7                  # output row r needs input rows up to r + 7

REG_ID = 0x000
REG_CTRL = 0x004
REG_GEOMETRY = 0x008
REG_BAYER = 0x00C
REG_THRESHOLD = 0x010
REG_CHROMA_SW0 = 0x014
REG_CHROMA_SW1 = 0x018
REG_IRQ_STATUS = 0x030
REG_IRQ_ENABLE = 0x034
REG_ERR_STATUS = 0x038
REG_STATUS = 0x03C
REG_FRAME_COUNT = 0x040
REG_FRAME_STATUS = 0x044
REG_STAT_GREEN_H = 0x048
REG_STAT_GREEN_V = 0x04C
REG_STAT_FLAGGED = 0x050
REG_CNOISE_BASE = 0x100
REG_CRANGE_BASE = 0x180
DM_ID_VALUE = 0x534E4401

CTRL_CHROMA_EN = 1

ERR_SHORT_LINE = m.ERR_SHORT_LINE
ERR_LONG_LINE = m.ERR_LONG_LINE
ERR_MISSING_SOF = m.ERR_MISSING_SOF
ERR_EARLY_SOF = m.ERR_EARLY_SOF
ERR_CONFIG = m.ERR_CONFIG
ERR_MASK = 0x4F

# green decisions; -1 marks a G site
MEAN = 0
HORIZONTAL = 1
VERTICAL = 2

# diagonal decisions of the red and blue stage; -1 marks a site without one
DIAG_MEAN = 0
DIAG_FIRST = 1                   # along (y - 1, x - 1) to (y + 1, x + 1)
DIAG_SECOND = 2                  # along (y - 1, x + 1) to (y + 1, x - 1)

# pair decisions of the red and blue stage, one per pair of same-color neighbours
PAIR_NEAR = 0                    # the two differences agree: their mean
PAIR_MEAN = 1                    # they disagree, both sides as near in green: the mean, limited
PAIR_FIRST = 2                   # they disagree: the first side only, limited
PAIR_SECOND = 3                  # they disagree: the second side only, limited
PAIR_SPLIT = 4096                # D8 disagreement (eighths, 512 DN) that splits a pair

DEFAULT_BUILD = {
    "PIXELS_PER_CLOCK": 4,
    "MAX_WIDTH": 4096,
    "MAX_HEIGHT": 4096,
}

# R and B parities (y % 2, x % 2) per phase
RED_SITE = {0: (0, 0), 1: (0, 1), 2: (1, 0), 3: (1, 1)}
BLUE_SITE = {0: (1, 1), 1: (1, 0), 2: (0, 1), 3: (0, 0)}


# ARITHMETIC

def clamp(x):
    return np.clip(as_int(x), 0, PIX_MAX)


def round_eighths(x):
    """Whole DN of a value in eighths, halves rounded up"""
    return (as_int(x) + 4) >> 3


def round_quarters(x):
    """Whole DN of a value in quarters, halves rounded up"""
    return (as_int(x) + 2) >> 2


def site_masks(height, width, phase):
    """Boolean planes (red, blue) of a frame"""
    y = np.arange(height)[:, None] % 2
    x = np.arange(width)[None, :] % 2
    ry, rx = RED_SITE[phase]
    by, bx = BLUE_SITE[phase]
    red = (y == ry) & (x == rx)
    blue = (y == by) & (x == bx)
    return red, blue


def mirror_pad(plane, pad):
    """Mirror about the edge pixel: index -v reads v, H - 1 + v reads H - 1 - v"""
    return np.pad(as_int(plane), pad, mode="reflect")


def shifted(padded, pad, dy, dx, height, width):
    return padded[pad + dy:pad + dy + height, pad + dx:pad + dx + width]


def green_plane(raw, phase, threshold):
    """Rounded G, G8 in eighths and the decision of every site (-1 at G sites)"""
    raw = as_int(raw)
    height, width = raw.shape
    red, blue = site_masks(height, width, phase)
    color = red | blue
    pad = 2
    p = mirror_pad(raw, pad)

    def at(dy, dx):
        return shifted(p, pad, dy, dx, height, width)

    lh = 2 * raw - at(0, -2) - at(0, 2)
    gh = np.abs(at(0, -1) - at(0, 1)) + np.abs(lh)
    eh = 2 * (at(0, -1) + at(0, 1)) + lh
    lv = 2 * raw - at(-2, 0) - at(2, 0)
    gv = np.abs(at(-1, 0) - at(1, 0)) + np.abs(lv)
    ev = 2 * (at(-1, 0) + at(1, 0)) + lv
    horizontal = gh + threshold < gv
    vertical = gv + threshold < gh
    s = np.where(horizontal, 2 * eh, np.where(vertical, 2 * ev, eh + ev))
    green8 = np.where(color, np.clip(s, 0, G8_MAX), 8 * raw)
    decision = np.where(horizontal, HORIZONTAL, np.where(vertical, VERTICAL, MEAN))
    decision = np.where(color, decision, -1)
    return round_eighths(green8), green8, decision


def diagonal_choice(raw_at, green_at, threshold):
    """Diagonal decision at a color site from mirrored accessors"""
    d1 = (np.abs(raw_at(-1, -1) - raw_at(1, 1))
          + np.abs(2 * green_at(0, 0) - green_at(-1, -1) - green_at(1, 1)))
    d2 = (np.abs(raw_at(-1, 1) - raw_at(1, -1))
          + np.abs(2 * green_at(0, 0) - green_at(-1, 1) - green_at(1, -1)))
    first = d1 + threshold < d2
    second = d2 + threshold < d1
    return np.where(first, DIAG_FIRST, np.where(second, DIAG_SECOND, DIAG_MEAN))


def pair_sum(diff_a, diff_b, green_a, green_b, green_o):
    """Sum of two D8 of one color and its pair decision. When the two differ by more than
    PAIR_SPLIT, the side nearer the center in rounded G counts twice."""
    split = np.abs(diff_a - diff_b) > PAIR_SPLIT
    near_a = np.abs(green_a - green_o)
    near_b = np.abs(green_b - green_o)
    side = np.where(~split, PAIR_NEAR, np.where(near_a < near_b, PAIR_FIRST,
                                                np.where(near_b < near_a, PAIR_SECOND, PAIR_MEAN)))
    total = np.where(side == PAIR_FIRST, 2 * diff_a,
                     np.where(side == PAIR_SECOND, 2 * diff_b, diff_a + diff_b))
    return total, side


def limit_difference(value, split, low, high, green8_o):
    """A split difference kept to the range of the raw samples it came from, in quarters"""
    lower = (8 * low + 1 - green8_o) >> 1
    upper = (8 * high + 1 - green8_o) >> 1
    return np.where(split, np.minimum(np.maximum(value, lower), upper), value)


def red_blue_pairs(raw, green8, phase, threshold, diagonal=None):
    """Cr and Cb in quarters of a DN from G8, the diagonal decision (-1 at G sites) and the
    pair decisions (row + 4 column at G sites, first + 4 second diagonal at R and B sites).
    diagonal, when given, overrides the decision (for a model whose G differs)."""
    raw = as_int(raw)
    green8 = as_int(green8)
    height, width = raw.shape
    red, blue = site_masks(height, width, phase)
    pad = 1
    praw = mirror_pad(raw, pad)
    pgreen8 = mirror_pad(green8, pad)
    pgreen = round_eighths(pgreen8)
    pdiff = 8 * praw - pgreen8

    def raw_at(dy, dx):
        return shifted(praw, pad, dy, dx, height, width)

    def green_at(dy, dx):
        return shifted(pgreen, pad, dy, dx, height, width)

    def diff_at(dy, dx):
        return shifted(pdiff, pad, dy, dx, height, width)

    def pair(first, second):
        return pair_sum(diff_at(*first), diff_at(*second), green_at(*first), green_at(*second),
                        green_at(0, 0))

    def span(*positions):
        samples = np.stack([raw_at(*p) for p in positions])
        return samples.min(axis=0), samples.max(axis=0)

    # diagonals
    choice = diagonal_choice(raw_at, green_at, threshold)
    if diagonal is not None:
        choice = np.where(diagonal >= 0, diagonal, choice)
    s1, side1 = pair((-1, -1), (1, 1))
    s2, side2 = pair((-1, 1), (1, -1))
    across = np.where(choice == DIAG_FIRST, (s1 + 2) >> 2,
                      np.where(choice == DIAG_SECOND, (s2 + 2) >> 2, (s1 + s2 + 4) >> 3))
    split1 = side1 != PAIR_NEAR
    split2 = side2 != PAIR_NEAR
    split = np.where(choice == DIAG_FIRST, split1,
                     np.where(choice == DIAG_SECOND, split2, split1 | split2))
    across = limit_difference(across, split, *span((-1, -1), (1, 1), (-1, 1), (1, -1)), green8)

    # row and column
    sh, side_h = pair((0, -1), (0, 1))
    sv, side_v = pair((-1, 0), (1, 0))
    row_mean = limit_difference((sh + 2) >> 2, side_h != PAIR_NEAR, *span((0, -1), (0, 1)), green8)
    column_mean = limit_difference((sv + 2) >> 2, side_v != PAIR_NEAR, *span((-1, 0), (1, 0)),
                                   green8)

    red_row = (np.arange(height) % 2 == RED_SITE[phase][0])[:, None]
    own = (diff_at(0, 0) + 1) >> 1
    cr = np.where(red, own, np.where(blue, across, np.where(red_row, row_mean, column_mean)))
    cb = np.where(blue, own, np.where(red, across, np.where(red_row, column_mean, row_mean)))
    color = red | blue
    decision = np.where(color, choice, -1)
    pairs = np.where(color, side1 + 4 * side2, side_h + 4 * side_v)
    return cr, cb, decision, pairs


def red_blue(raw, green8, phase, threshold, diagonal=None):
    """Cr, Cb and the diagonal decision of red_blue_pairs"""
    return red_blue_pairs(raw, green8, phase, threshold, diagonal)[:3]


def sigma_c(level, cnoise):
    return np.maximum(m.lut_interp(cnoise, level, 8), SIGMA_MIN)


def range_weight(v, crange):
    table = np.concatenate([as_int(crange), np.zeros(1, dtype=np.int64)])
    v = as_int(v)
    inside = m.lut_interp(table, np.minimum(v, 4095), 4)
    return np.where(v >= 4096, 0, inside)


def weight_class(dy, dx):
    a, b = sorted((abs(dy) // 2, abs(dx) // 2))
    return {(0, 0): 0, (0, 1): 1, (1, 1): 2, (0, 2): 3, (1, 2): 4, (2, 2): 5}[(a, b)]


def signed_mean(total, weight_sum):
    """Whole DN of a weighted sum of quarters:
    sign(S) min(4095, (|S| q + 2^(e+18)) >> (e+19)) with q = RCP(NORM(SW))"""
    total = as_int(total)
    e = m.msb(weight_sum)
    q = m.rcp(m.norm(weight_sum))
    magnitude = (np.abs(total) * q + np.left_shift(1, e + 18)) >> (e + 19)
    return np.sign(total) * np.minimum(PIX_MAX, magnitude)


def chroma_ratio(d, s):
    """Ratio index of a distance d in quarters against sigma s: stn_ratio with PRE_SHIFT 2"""
    e = m.msb(s)
    r = m.rcp(m.norm(s))
    shift = e + 3 + CDIST_SHIFT
    return (as_int(d) * r + np.left_shift(1, shift - 1)) >> shift


def chroma_filter(green, cr, cb, cfg):
    """(R, G, B) of the chroma stage from the rounded G and Cr, Cb in quarters; the filter
    only runs with chroma_en"""
    green = as_int(green)
    cr = as_int(cr)
    cb = as_int(cb)
    if not cfg["chroma_en"]:
        return clamp(green + round_quarters(cr)), green.copy(), clamp(green + round_quarters(cb))
    height, width = green.shape
    pad = 4
    pcr = mirror_pad(cr, pad)
    pcb = mirror_pad(cb, pad)
    s = sigma_c(green, cfg["cnoise"])
    sw = np.zeros_like(green)
    sr = np.zeros_like(green)
    sb = np.zeros_like(green)
    for dy in TAP_STEPS:
        for dx in TAP_STEPS:
            tap_cr = shifted(pcr, pad, dy, dx, height, width)
            tap_cb = shifted(pcb, pad, dy, dx, height, width)
            d = np.abs(tap_cr - cr) + np.abs(tap_cb - cb)
            v = chroma_ratio(d, s)
            w = int(cfg["csw"][weight_class(dy, dx)]) * range_weight(v, cfg["crange"])
            if dy == 0 and dx == 0:
                w = np.maximum(w, 1)
            sw += w
            sr += w * tap_cr
            sb += w * tap_cb
    cr_out = signed_mean(sr, sw)
    cb_out = signed_mean(sb, sw)
    return clamp(green + cr_out), green.copy(), clamp(green + cb_out)


class DemosaicResult:
    pass


def demosaic(raw, cfg, flags=None):
    """Every stage of one frame from its context"""
    raw = as_int(raw)
    res = DemosaicResult()
    res.raw = raw
    res.green, res.green8, res.green_decision = green_plane(raw, cfg["phase"], cfg["threshold"])
    res.cr, res.cb, res.diagonal, res.pairs = red_blue_pairs(raw, res.green8, cfg["phase"],
                                                             cfg["threshold"])
    res.red_out, res.green_out, res.blue_out = chroma_filter(res.green, res.cr, res.cb, cfg)
    res.rgb = np.stack([res.red_out, res.green_out, res.blue_out], axis=2)
    res.green_h = int(np.sum(res.green_decision == HORIZONTAL))
    res.green_v = int(np.sum(res.green_decision == VERTICAL))
    flags = np.zeros(raw.shape[0], dtype=bool) if flags is None else np.asarray(flags, dtype=bool)
    res.flags = flags.copy()
    res.flagged = int(flags.sum())
    return res


def pack_pixel(r, g, b):
    return int(r) | (int(g) << 12) | (int(b) << 24)


# FRAME CONTEXT

def default_cfg():
    return {"width": 0, "height": 0, "phase": 0, "chroma_en": 0, "threshold": 0,
            "csw": [0] * CSW_N, "cnoise": [0] * CNOISE_N, "crange": [0] * CRANGE_N,
            "missing_sof": 0}


def cfg_layout():
    """(name, lsb, width or (count, width)) of one DM_CFG_W context"""
    fields = [("width", m.WIDTH_W), ("height", m.HEIGHT_W), ("phase", 2), ("chroma_en", 1),
              ("threshold", GRAD_W), ("csw", (CSW_N, 8)), ("cnoise", (CNOISE_N, 12)),
              ("crange", (CRANGE_N, 8))]
    return m.field_layout(fields)


def cfg_pack(cfg):
    return m.pack_fields(cfg_layout()[0], cfg)


# REGISTERS

def register_masks():
    masks = {REG_CTRL: 0x1, REG_GEOMETRY: 0x1FFF3FFF, REG_BAYER: 0x3, REG_THRESHOLD: 0x3FFF,
             REG_CHROMA_SW0: 0xFFFFFFFF, REG_CHROMA_SW1: 0xFFFF, REG_IRQ_ENABLE: 0x3}
    for index in range(CNOISE_N):
        masks[REG_CNOISE_BASE + 4 * index] = 0xFFF
    for index in range(CRANGE_N):
        masks[REG_CRANGE_BASE + 4 * index] = 0xFF
    return masks


STATUS_REGISTERS = {REG_IRQ_STATUS, REG_ERR_STATUS, REG_STATUS, REG_FRAME_COUNT,
                    REG_FRAME_STATUS, REG_STAT_GREEN_H, REG_STAT_GREEN_V, REG_STAT_FLAGGED}
READ_ONLY = {REG_ID, REG_STATUS, REG_FRAME_COUNT, REG_FRAME_STATUS, REG_STAT_GREEN_H,
             REG_STAT_GREEN_V, REG_STAT_FLAGGED}


def strobe_mask(strobe):
    mask = 0
    for lane in range(4):
        if (strobe >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return mask


class DmRegisters:
    def __init__(self):
        self.masks = register_masks()
        self.reset()

    def reset(self):
        self.value = {addr: 0 for addr in self.masks}
        self.irq_status = 0
        self.err_status = 0
        self.frame_count = 0
        self.frame_status = 0
        self.green_h = 0
        self.green_v = 0
        self.flagged = 0

    def write(self, addr, data, strobe=0xF):
        addr &= 0xFFC
        lanes = strobe_mask(strobe)
        if addr in self.masks:
            merged = (self.value[addr] & ~lanes) | (data & lanes)
            self.value[addr] = merged & self.masks[addr]
        elif addr == REG_IRQ_STATUS:
            self.irq_status &= ~(data & lanes) & 0x3
        elif addr == REG_ERR_STATUS:
            self.err_status &= ~(data & lanes) & ERR_MASK

    def mapped(self, addr):
        addr &= 0xFFC
        return addr in self.masks or addr in STATUS_REGISTERS or addr == REG_ID

    def read(self, addr):
        addr &= 0xFFC
        if addr in self.masks:
            return self.value[addr]
        fixed = {
            REG_ID: DM_ID_VALUE,
            REG_IRQ_STATUS: self.irq_status,
            REG_ERR_STATUS: self.err_status,
            REG_STATUS: 0,
            REG_FRAME_COUNT: self.frame_count & 0xFFFFFFFF,
            REG_FRAME_STATUS: self.frame_status,
            REG_STAT_GREEN_H: self.green_h,
            REG_STAT_GREEN_V: self.green_v,
            REG_STAT_FLAGGED: self.flagged,
        }
        return fixed.get(addr, 0)

    def error(self, bit):
        self.err_status |= 1 << bit
        self.irq_status |= 2

    def snapshot(self):
        geometry = self.value[REG_GEOMETRY]
        sw0 = self.value[REG_CHROMA_SW0]
        sw1 = self.value[REG_CHROMA_SW1]
        cfg = default_cfg()
        cfg.update({
            "width": geometry & 0x3FFF,
            "height": (geometry >> 16) & 0x1FFF,
            "phase": self.value[REG_BAYER] & 3,
            "chroma_en": self.value[REG_CTRL] & CTRL_CHROMA_EN,
            "threshold": self.value[REG_THRESHOLD],
            "csw": [(sw0 >> (8 * i)) & 0xFF for i in range(4)] + [sw1 & 0xFF, (sw1 >> 8) & 0xFF],
            "cnoise": [self.value[REG_CNOISE_BASE + 4 * i] for i in range(CNOISE_N)],
            "crange": [self.value[REG_CRANGE_BASE + 4 * i] for i in range(CRANGE_N)],
        })
        return cfg


def geometry_legal(cfg, build):
    return m.geometry_legal(cfg, build)


# TRANSACTION-LEVEL MODEL

class DmModel(m.TnrModel):
    """Ports-level model of stn_dm_top. The ingress rules (frame starts, short and long lines,
    missing and early starts, dropped frames) are inherited from the stn_top model."""

    PIXEL_BITS = 36

    def __init__(self, build=None):
        self.build = dict(DEFAULT_BUILD)
        self.build.update(build or {})
        self.ppc = self.build["PIXELS_PER_CLOCK"]
        self.regs = DmRegisters()
        self.expect = []                 # (data, tuser, tlast) or "X" or "D"
        self.frames = []                 # every legal frame, complete or cut by a reset
        self.quiet = True
        self.reset_state()

    def reset_state(self):
        self.regs.reset()
        self.mode = "idle"               # idle, frame, drop, discard
        self.frame = None
        self.frame_number = 0
        self.since_drain = []

    # EVENTS
    def write(self, addr, data, strobe=0xF):
        self.regs.write(addr, data, strobe)

    def read(self, addr):
        addr &= 0xFFC
        if addr in STATUS_REGISTERS and not self.quiet:
            raise m.ModelError("read of 0x%03X depends on timing: drain first" % addr)
        return self.regs.read(addr)

    def reset(self):
        if self.frame is not None:
            self.finish_partial(self.frame)
        self.expect.append("X")
        self.reset_state()
        self.quiet = True

    def end(self):
        if self.mode != "idle":
            raise m.ModelError("end while the ingress is inside a frame (%s)" % self.mode)

    # INGRESS
    def start_frame(self, missing):
        cfg = self.regs.snapshot()
        if not geometry_legal(cfg, self.build):
            self.mode = "drop"
            self.regs.error(ERR_CONFIG)
            return False
        cfg["missing_sof"] = int(missing)
        frame = m.Frame(self.frame_number, cfg)
        frame.context = self.frame_number % 2
        if missing:
            frame.errors |= 1 << ERR_MISSING_SOF
            self.regs.error(ERR_MISSING_SOF)
        self.frame = frame
        self.frame_number += 1
        self.mode = "frame"
        return True

    # FRAME COMPLETION
    def finish_frame(self, frame):
        frame.complete = True
        frame.result = demosaic(frame.image, frame.cfg, frame.flags)
        self.emit(frame, frame.height)
        self.latch(frame)
        self.since_drain.append(frame)

    def finish_partial(self, frame):
        """Frame cut by a reset: only rows whose whole window has arrived can leave"""
        frame.result = demosaic(frame.image, frame.cfg, frame.flags)
        self.emit(frame, max(0, frame.row - INPUT_AHEAD))
        frame.partial = True
        self.frames.append(frame)

    def pixel_word(self, frame, y, x):
        return pack_pixel(*frame.result.rgb[y, x])

    def latch(self, frame):
        res = frame.result
        frame.status = frame.errors & 0xF
        self.regs.frame_status = frame.status
        self.regs.frame_count += 1
        self.regs.green_h = res.green_h
        self.regs.green_v = res.green_v
        self.regs.flagged = res.flagged
        self.regs.irq_status |= 1
        self.frames.append(frame)
