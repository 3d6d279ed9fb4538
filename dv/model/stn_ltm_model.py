"""Bit-exact model of stn_ltm_top.

run(frames, regs_per_frame, params) -> (outputs, stats), one entry of each per input frame.

A frame is a 2-D array of 16-bit pixels, or a list of rows of any length, in which a short or
long row is malformed as given and missing rows make the next frame's start early. A dict
{"rows": rows} may add "sof": False (no tuser) and "row_open": True (no tlast on the last row).
The entry of regs_per_frame is a context (keys of default_cfg), a list of (address, data) writes,
or None, and is written before the frame's first beat. params holds the build parameters. When it
also holds "pad_start" and "flags", per frame or as one list for a single frame, the arrays are
taken as the ingress delivered them and processed with their contexts directly.

An output is the RAW12 frame, or None for a dropped or unfinished frame. Stats hold "histogram",
"limited", "clamped", "flagged", "status", "pad_start" (first padded pixel of each row) and
"flags". process_frame gives every intermediate plane of one frame.
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_model as m  # noqa: E402
from stn_model import as_int  # noqa: E402

# FORMATS
IN_MAX = 65535
OUT_MAX = 4095
STOP = 4096                      # log values in stops, 12 fraction bits
Y_MAX = (1 << 24) - 1            # luma in 1/256 DN
Y_FLOOR = 256
G_MAX = 65535
GP_MIN = -(1 << 17)
GP_MAX = (1 << 17) - 1
F_MAX = 65535
LEVELS = 3
TONE_N = 33
DETAIL_N = 17
HIST_BINS = 32
HIST_SHIFT = 11
LOG2_SEGMENTS = 64
EXP2_SEGMENTS = 64
MIN_WIDTH = 64
MIN_HEIGHT = 64
LEAD = 61                        # output row r waits for input row min(r + 61, H - 1)
LOOKAHEAD = 57                   # raw rows an output row reads beyond its own

REDUCE_TAPS = (1, 4, 6, 4, 1)

# REGISTER MAP
REG_ID = 0x000
REG_GEOMETRY = 0x008
REG_LUMA_TOP = 0x00C
REG_LUMA_BOTTOM = 0x010
REG_GAIN_LIMIT = 0x014
REG_IRQ_STATUS = 0x030
REG_IRQ_ENABLE = 0x034
REG_ERR_STATUS = 0x038
REG_STATUS = 0x03C
REG_FRAME_COUNT = 0x040
REG_FRAME_STATUS = 0x044
REG_STAT_LIMITED = 0x048
REG_STAT_CLAMPED = 0x04C
REG_STAT_FLAGGED = 0x050
REG_HIST_BASE = 0x080
REG_TONE_BASE = 0x100
REG_DETAIL_BASE = (0x200, 0x280, 0x300)
LTM_ID_VALUE = 0x534E4C01

LUMA_RESET = 0x00400040
GAIN_LIMIT_RESET = 0x7FFF8000

ERR_SHORT_LINE = m.ERR_SHORT_LINE
ERR_LONG_LINE = m.ERR_LONG_LINE
ERR_MISSING_SOF = m.ERR_MISSING_SOF
ERR_EARLY_SOF = m.ERR_EARLY_SOF
ERR_CONFIG = m.ERR_CONFIG
ERR_MASK = 0x4F
FST_MASK = 0x0F

DEFAULT_BUILD = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096, "MAX_HEIGHT": 4096}


# TABLES

def half_up(values):
    return np.floor(np.asarray(values, dtype=np.float64) + 0.5).astype(np.int64)


def log2_table():
    """LOG2[i] = round(4096 log2(1 + i/64)), i = 0 to 64"""
    i = np.arange(LOG2_SEGMENTS + 1)
    return half_up(STOP * np.log2(1.0 + i / float(LOG2_SEGMENTS)))


def exp2_table():
    """EXP2[i] = round(32768 2^(i/64)), i = 0 to 64"""
    i = np.arange(EXP2_SEGMENTS + 1)
    return half_up(32768.0 * np.exp2(i / float(EXP2_SEGMENTS)))


LOG2 = log2_table()
EXP2 = exp2_table()


# FRAME CONTEXT

def signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def tone_line(slope, offset):
    """Knots of T(x) = slope x + offset, x and offset in stops"""
    return [int(round(STOP * (slope * k / 2.0 + offset))) for k in range(TONE_N)]


def identity_detail():
    return [1024 * j for j in range(DETAIL_N)]


def detail_knee(knee, slope, small_slope=1.0):
    """Knots of F: slope small_slope up to the knee (stops), then slope"""
    knots = []
    for j in range(DETAIL_N):
        x = j / 4.0
        y = small_slope * x if x <= knee else small_slope * knee + slope * (x - knee)
        knots.append(int(round(STOP * y)))
    return knots


def default_cfg(width=0, height=0):
    """Every context field at its reset value"""
    return {"width": width, "height": height, "w00": 64, "w01": 64, "w10": 64, "w11": 64,
            "gain_min": -8 * STOP, "gain_max": 8 * STOP - 1, "tone": [0] * TONE_N,
            "detail0": [0] * DETAIL_N, "detail1": [0] * DETAIL_N, "detail2": [0] * DETAIL_N}


def identity_cfg(width, height, offset=-4.0):
    """T(x) = x + offset, identity remaps, open gain limits"""
    cfg = default_cfg(width, height)
    cfg.update({"tone": tone_line(1.0, offset), "detail0": identity_detail(),
                "detail1": identity_detail(), "detail2": identity_detail()})
    return cfg


def cfg_to_writes(cfg):
    """APB writes (address, data) that program every shadowed register of a context"""
    writes = [(REG_GEOMETRY, (int(cfg["height"]) & 0x1FFF) << 16 | (int(cfg["width"]) & 0x3FFF)),
              (REG_LUMA_TOP, (int(cfg["w01"]) & 0x1FF) << 16 | (int(cfg["w00"]) & 0x1FF)),
              (REG_LUMA_BOTTOM, (int(cfg["w11"]) & 0x1FF) << 16 | (int(cfg["w10"]) & 0x1FF)),
              (REG_GAIN_LIMIT, (int(cfg["gain_max"]) & 0xFFFF) << 16 | (int(cfg["gain_min"]) & 0xFFFF))]
    tables = [(REG_TONE_BASE, "tone", TONE_N, 0x3FFFF)]
    tables += [(REG_DETAIL_BASE[k], "detail%d" % k, DETAIL_N, 0xFFFF) for k in range(LEVELS)]
    for base, key, count, mask in tables:
        knots = list(cfg[key])
        if len(knots) != count:
            raise ValueError("%s has %d knots, %d expected" % (key, len(knots), count))
        writes.extend((base + 4 * k, int(v) & mask) for k, v in enumerate(knots))
    return writes


def geometry_legal(cfg, build=None):
    build = build or DEFAULT_BUILD
    width, height = cfg["width"], cfg["height"]
    return (MIN_WIDTH <= width <= build["MAX_WIDTH"] and width % 4 == 0
            and MIN_HEIGHT <= height <= build["MAX_HEIGHT"] and height % 2 == 0)


# LUMA AND LOG2

def luma(image, cfg):
    """Y of every quad in 1/256 DN, saturated"""
    p = as_int(image)
    y = (int(cfg["w00"]) * p[0::2, 0::2] + int(cfg["w01"]) * p[0::2, 1::2]
         + int(cfg["w10"]) * p[1::2, 0::2] + int(cfg["w11"]) * p[1::2, 1::2])
    return np.minimum(y, Y_MAX)


def log2_fixed(y):
    """G0 in unsigned 4.12 stops above 1 DN"""
    y = np.maximum(as_int(y), Y_FLOOR)
    e = m.msb(y)
    a = np.left_shift(y, 23 - e) & 0x7FFFFF
    i = a >> 17
    u = (a >> 6) & 0x7FF
    step = ((LOG2[i + 1] - LOG2[i]) * u + 1024) >> 11
    return np.minimum(STOP * (e - 8) + LOG2[i] + step, G_MAX)


def padded_quads(pad_start, height, width):
    """Quads holding a padded pixel in either row; pad_start is the first padded pixel of each row"""
    if pad_start is None:
        return np.zeros((height // 2, width // 2), dtype=bool)
    start = as_int(pad_start).reshape(height)
    first = np.minimum(start[0::2], start[1::2])
    return 2 * np.arange(width // 2)[None, :] >= first[:, None]


def substitute(g0, padded):
    """A padded quad takes the G0 used for the quad above it; quad row 0 keeps its own"""
    used = np.array(g0)
    for row in range(1, used.shape[0]):
        used[row] = np.where(padded[row], used[row - 1], used[row])
    return used


# PYRAMID

def mirror(index, count):
    index = as_int(index)
    return np.where(index < 0, -index, np.where(index >= count, 2 * count - 2 - index, index))


def reduce_axis(plane, axis):
    count = plane.shape[axis]
    centre = 2 * np.arange((count + 1) // 2)
    total = 0
    for offset, weight in zip(range(-2, 3), REDUCE_TAPS):
        total = total + weight * np.take(plane, mirror(centre + offset, count), axis=axis)
    return total


def reduce(level):
    """Gk+1 from Gk: 5 x 5 binomial, decimation by two, mirrored edges, one rounding"""
    rows = reduce_axis(reduce_axis(as_int(level), 1), 0)
    return (rows + 128) >> 8


def expand_axis(plane, axis, fine):
    coarse = plane.shape[axis]
    half = np.arange(fine) // 2
    even = (np.arange(fine) % 2 == 0)
    taps = [(half - 1, np.where(even, 1, 0)), (half, np.where(even, 6, 4)),
            (half + 1, np.where(even, 1, 4))]
    total = 0
    for index, weight in taps:
        shape = [1] * plane.ndim
        shape[axis] = fine
        total = total + weight.reshape(shape) * np.take(plane, mirror(index, coarse), axis=axis)
    return total


def expand(coarse, shape):
    """Coarse level to the fine size: weights 1 6 1 and 4 4 per direction, coarse index mirrored"""
    rows = expand_axis(expand_axis(as_int(coarse), 0, shape[0]), 1, shape[1])
    return (rows + 32) >> 6


def detail_remap(lap, knots):
    """fk(L): F of |L| through 17 knots a quarter stop apart, sign of L restored"""
    knots = as_int(knots)
    x = np.abs(as_int(lap))
    j = np.minimum(x >> 10, DETAIL_N - 2)
    u = x - 1024 * j
    f = np.clip(knots[j] + (((knots[j + 1] - knots[j]) * u + 512) >> 10), 0, F_MAX)
    return np.where(as_int(lap) < 0, -f, f)


def tone(g3, knots):
    """T(G3) through 33 knots half a stop apart"""
    knots = as_int(knots)
    g3 = as_int(g3)
    j = g3 >> 11
    u = g3 & 0x7FF
    return knots[j] + (((knots[j + 1] - knots[j]) * u + 1024) >> 11)


# GAIN

def gain_limit(d, cfg):
    """g and whether the limits changed it; GAIN_MAX applies last"""
    d = as_int(d)
    g = np.minimum(np.maximum(d, int(cfg["gain_min"])), int(cfg["gain_max"]))
    return g, g != d


def exp2_mantissa(g):
    """M in unsigned 1.15 and the shift s = 15 - n"""
    g = as_int(g)
    n = g >> 12
    f = g & 0xFFF
    i = f >> 6
    v = f & 0x3F
    mant = EXP2[i] + (((EXP2[i + 1] - EXP2[i]) * v + 32) >> 6)
    return mant, 15 - n


def apply_gain(image, g):
    """Output pixels and which of them were clamped"""
    mant, shift = exp2_mantissa(g)
    mant = np.repeat(np.repeat(mant, 2, axis=0), 2, axis=1)
    shift = np.repeat(np.repeat(shift, 2, axis=0), 2, axis=1)
    value = (as_int(image) * mant + np.left_shift(1, shift - 1)) >> shift
    return np.minimum(value, OUT_MAX), value > OUT_MAX


# ONE FRAME

class FrameResult:
    pass


def process_frame(image, cfg, pad_start=None, flags=None):
    """Every stage of one frame from its context, as the ingress delivered it"""
    image = as_int(image)
    height, width = image.shape
    if height % 2 or width % 2:
        raise ValueError("frame of %d x %d" % (width, height))
    res = FrameResult()
    res.y = luma(image, cfg)
    res.g0_own = log2_fixed(res.y)
    res.padded = padded_quads(pad_start, height, width)
    levels = [substitute(res.g0_own, res.padded)]
    for _ in range(LEVELS):
        levels.append(reduce(levels[-1]))
    res.levels = levels

    collapsed = [None] * (LEVELS + 1)
    res.laplacians = [None] * LEVELS
    collapsed[LEVELS] = tone(levels[LEVELS], cfg["tone"])
    for k in range(LEVELS - 1, -1, -1):
        shape = levels[k].shape
        res.laplacians[k] = levels[k] - expand(levels[k + 1], shape)
        remap = detail_remap(res.laplacians[k], cfg["detail%d" % k])
        collapsed[k] = np.clip(expand(collapsed[k + 1], shape) + remap, GP_MIN, GP_MAX)
    res.collapsed = collapsed

    res.d = collapsed[0] - levels[0]
    res.g, res.limited = gain_limit(res.d, cfg)
    res.out, res.clamped = apply_gain(image, res.g)
    flags = np.zeros(height, dtype=bool) if flags is None else np.asarray(flags, dtype=bool)
    res.flags = flags.reshape(height).copy()
    res.pad_start = (np.full(height, width, dtype=np.int64) if pad_start is None
                     else as_int(pad_start).reshape(height).copy())
    res.stats = {
        "histogram": [int(v) for v in np.bincount((levels[LEVELS] >> HIST_SHIFT).reshape(-1),
                                                  minlength=HIST_BINS)],
        "limited": int(res.limited.sum()),
        "clamped": int(res.clamped.sum()),
        "flagged": int(res.flags.sum()),
    }
    return res


# REGISTERS

def strobe_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


def register_masks():
    masks = {REG_GEOMETRY: 0x1FFF3FFF, REG_LUMA_TOP: 0x01FF01FF, REG_LUMA_BOTTOM: 0x01FF01FF,
             REG_GAIN_LIMIT: 0xFFFFFFFF, REG_IRQ_ENABLE: 0x3}
    for k in range(TONE_N):
        masks[REG_TONE_BASE + 4 * k] = 0x3FFFF
    for base in REG_DETAIL_BASE:
        for k in range(DETAIL_N):
            masks[base + 4 * k] = 0xFFFF
    return masks


RESET_VALUES = {REG_LUMA_TOP: LUMA_RESET, REG_LUMA_BOTTOM: LUMA_RESET,
                REG_GAIN_LIMIT: GAIN_LIMIT_RESET}
STAT_REGISTERS = ([REG_FRAME_COUNT, REG_FRAME_STATUS, REG_STAT_LIMITED, REG_STAT_CLAMPED,
                   REG_STAT_FLAGGED] + [REG_HIST_BASE + 4 * k for k in range(HIST_BINS)])
STATUS_REGISTERS = set([REG_IRQ_STATUS, REG_ERR_STATUS, REG_STATUS] + STAT_REGISTERS)


class LtmRegisters:
    def __init__(self):
        self.masks = register_masks()
        self.reset()

    def reset(self):
        self.value = {addr: RESET_VALUES.get(addr, 0) for addr in self.masks}
        self.irq_status = 0
        self.err_status = 0
        self.frame_count = 0
        self.frame_status = 0
        self.stats = {"histogram": [0] * HIST_BINS, "limited": 0, "clamped": 0, "flagged": 0}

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
        return addr == REG_ID or addr in self.masks or addr in STATUS_REGISTERS

    def read(self, addr):
        addr &= 0xFFC
        if addr in self.masks:
            return self.value[addr]
        if REG_HIST_BASE <= addr < REG_HIST_BASE + 4 * HIST_BINS:
            return self.stats["histogram"][(addr - REG_HIST_BASE) // 4] & 0xFFFFFFFF
        fixed = {REG_ID: LTM_ID_VALUE, REG_IRQ_STATUS: self.irq_status,
                 REG_ERR_STATUS: self.err_status, REG_STATUS: 0,
                 REG_FRAME_COUNT: self.frame_count & 0xFFFFFFFF,
                 REG_FRAME_STATUS: self.frame_status,
                 REG_STAT_LIMITED: self.stats["limited"] & 0xFFFFFFFF,
                 REG_STAT_CLAMPED: self.stats["clamped"] & 0xFFFFFFFF,
                 REG_STAT_FLAGGED: self.stats["flagged"] & 0xFFFFFFFF}
        return fixed.get(addr, 0)

    def irq_lines(self):
        """(irq_frame_done, irq_error)"""
        enable = self.value[REG_IRQ_ENABLE]
        return self.irq_status & enable & 1, (self.irq_status & enable) >> 1 & 1

    def error(self, bit):
        self.err_status |= 1 << bit
        self.irq_status |= 2

    def latch(self, status, stats):
        self.frame_status = status
        self.frame_count += 1
        self.stats = {"histogram": list(stats["histogram"]), "limited": stats["limited"],
                      "clamped": stats["clamped"], "flagged": stats["flagged"]}
        self.irq_status |= 1

    def snapshot(self):
        geometry = self.value[REG_GEOMETRY]
        top = self.value[REG_LUMA_TOP]
        bottom = self.value[REG_LUMA_BOTTOM]
        limit = self.value[REG_GAIN_LIMIT]
        cfg = {"width": geometry & 0x3FFF, "height": (geometry >> 16) & 0x1FFF,
               "w00": top & 0x1FF, "w01": (top >> 16) & 0x1FF,
               "w10": bottom & 0x1FF, "w11": (bottom >> 16) & 0x1FF,
               "gain_min": signed(limit, 16), "gain_max": signed(limit >> 16, 16),
               "tone": [signed(self.value[REG_TONE_BASE + 4 * k], 18) for k in range(TONE_N)]}
        for level, base in enumerate(REG_DETAIL_BASE):
            cfg["detail%d" % level] = [self.value[base + 4 * k] for k in range(DETAIL_N)]
        return cfg


# PORTS-LEVEL MODEL

class LtmModel(m.TnrModel):
    """Ports-level model of stn_ltm_top. The ingress rules (frame starts, short and long lines,
    missing and early starts, dropped frames) are inherited from the stn_top model; each row
    also keeps the pixel where its padding starts."""

    PIXEL_BITS = 12

    def __init__(self, build=None):
        self.build = dict(DEFAULT_BUILD)
        self.build.update(build or {})
        self.ppc = self.build["PIXELS_PER_CLOCK"]
        self.regs = LtmRegisters()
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
        frame.pad_start = np.full(frame.height, frame.width, dtype=np.int64)
        if missing:
            frame.errors |= 1 << ERR_MISSING_SOF
            self.regs.error(ERR_MISSING_SOF)
        self.frame = frame
        self.frame_number += 1
        self.mode = "frame"
        return True

    def line_error(self, bit):
        # Padding is recorded here, where the inherited ingress reports it, before the row advances.
        frame = self.frame
        if bit in (ERR_SHORT_LINE, ERR_EARLY_SOF):
            frame.pad_start[frame.row] = frame.col
        if bit == ERR_EARLY_SOF:
            frame.pad_start[frame.row + 1:] = 0
        super().line_error(bit)

    # FRAME COMPLETION
    def compute(self, frame):
        frame.result = process_frame(frame.image, frame.cfg, frame.pad_start, frame.flags)

    def finish_frame(self, frame):
        frame.complete = True
        self.compute(frame)
        self.emit(frame, frame.height)
        self.latch(frame)
        self.since_drain.append(frame)

    def finish_partial(self, frame):
        """Frame cut by a reset: only rows whose lead row had been written can have left"""
        self.compute(frame)
        self.emit(frame, max(0, frame.row - LEAD))
        frame.partial = True
        self.frames.append(frame)

    def pixel_word(self, frame, y, x):
        return int(frame.result.out[y, x])

    def latch(self, frame):
        frame.status = frame.errors & FST_MASK
        self.regs.latch(frame.status, frame.result.stats)
        self.frames.append(frame)


# FRAME-LEVEL INTERFACE

def frame_beats(frame, ppc):
    """(pixels, tuser, tlast) of one input frame"""
    sof = True
    row_open = False
    if isinstance(frame, dict):
        sof = frame.get("sof", True)
        row_open = frame.get("row_open", False)
        rows = frame["rows"]
    else:
        rows = frame
    beats = []
    for y, row in enumerate(rows):
        row = [int(v) for v in np.asarray(row).reshape(-1)]
        if len(row) % ppc:
            raise ValueError("row %d of %d pixels at %d pixels per clock" % (y, len(row), ppc))
        for x in range(0, len(row), ppc):
            first = int(sof and y == 0 and x == 0)
            last = x + ppc == len(row) and not (row_open and y == len(rows) - 1)
            beats.append((row[x:x + ppc], first, int(last)))
    return beats


def run_model(frames, regs_per_frame, build=None):
    """The ports-level model after every frame, and the model frame each input frame started"""
    model = LtmModel(build)
    started = []
    for frame, regs in zip(frames, regs_per_frame):
        if isinstance(regs, dict):
            regs = cfg_to_writes(regs)
        for addr, data in regs or []:
            model.write(addr, data)
        before = model.frame_number
        for pixels, tuser, tlast in frame_beats(frame, model.ppc):
            model.beat(pixels, tuser, tlast)
        started.append(before if model.frame_number > before else None)
    return model, started


def per_frame(value, index, count):
    if value is None:
        return None
    if count == 1 and len(value) != 1:
        return value
    return value[index]


def frame_stats(res, status):
    stats = dict(res.stats)
    stats["status"] = status
    stats["pad_start"] = [int(v) for v in res.pad_start]
    stats["flags"] = [bool(v) for v in res.flags]
    return stats


def run(frames, regs_per_frame, params=None):
    params = dict(params or {})
    build = {key: params.get(key, value) for key, value in DEFAULT_BUILD.items()}
    if "pad_start" in params or "flags" in params:
        outputs, stats = [], []
        cfg = default_cfg()
        for index, (image, regs) in enumerate(zip(frames, regs_per_frame)):
            if regs is not None:
                cfg = dict(regs)
            res = process_frame(image, cfg, per_frame(params.get("pad_start"), index, len(frames)),
                                per_frame(params.get("flags"), index, len(frames)))
            outputs.append(res.out)
            stats.append(frame_stats(res, 0))
        return outputs, stats

    model, started = run_model(frames, regs_per_frame, build)
    done = {frame.number: frame for frame in model.frames if frame.complete}
    outputs, stats = [], []
    for number in started:
        frame = done.get(number)
        outputs.append(None if frame is None else frame.result.out)
        stats.append(None if frame is None else frame_stats(frame.result, frame.status))
    return outputs, stats
