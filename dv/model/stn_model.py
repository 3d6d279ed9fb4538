import numpy as np

# SIZES AND REGISTER MAP
PIX_MAX = 4095
MIN_WIDTH = 16
MIN_HEIGHT = 8
LINE_DELAY = 10
WIDTH_W = 14
HEIGHT_W = 13
FSEQ_W = 4
SHIFT_W = 3
BIAS_W = 18
SPATIAL_N = 25
NOISE_N = 17
RANGE_N = 17
MOTION_N = 16
SIGMA_MIN = 16
SIGMA16_MIN = 256
S_MAX = 65520                        # largest 12.4 filtered pixel
MOTION_INDEX_END = 65536             # fallback index of the blend, 16 table steps
AXI_BYTES = 16

REG_ID = 0x000
REG_CTRL = 0x004
REG_GEOMETRY = 0x008
REG_BAYER = 0x00C
REG_MOTION = 0x010
REG_ZERO_BIAS = 0x014
REG_REF_BASE0_LO = 0x018
REG_REF_BASE0_HI = 0x01C
REG_REF_BASE1_LO = 0x020
REG_REF_BASE1_HI = 0x024
REG_IRQ_STATUS = 0x030
REG_IRQ_ENABLE = 0x034
REG_ERR_STATUS = 0x038
REG_STATUS = 0x03C
REG_FRAME_COUNT = 0x040
REG_FRAME_STATUS = 0x044
REG_STAT_FALLBACK = 0x048
REG_STAT_SAD_CNT = 0x04C
REG_STAT_SAD_LO = 0x050
REG_STAT_SAD_HI = 0x054
REG_STAT_SAD_MEAN = 0x058
REG_SPATIAL_BASE = 0x100
REG_NOISE_BASE = 0x180
REG_RANGE_BASE = 0x200
REG_MOTION_BASE = 0x280
STN_ID_VALUE = 0x534E5401

CTRL_SPATIAL_EN = 1
CTRL_TEMPORAL_EN = 2
CTRL_FORCE_ZERO_MV = 4
CTRL_SCENE_CUT = 8

ERR_SHORT_LINE = 0
ERR_LONG_LINE = 1
ERR_MISSING_SOF = 2
ERR_EARLY_SOF = 3
ERR_READ = 4
ERR_WRITE = 5
ERR_CONFIG = 6
FST_REF_POISONED = 4
FST_BLENDED = 8

DEFAULT_BUILD = {
    "PIXELS_PER_CLOCK": 4,
    "MAX_WIDTH": 4096,
    "MAX_HEIGHT": 4096,
    "SEARCH_RANGE": 2,
    "MAX_READS": 8,
    "ADDR_WIDTH": 32,
}


# ARITHMETIC

def as_int(x):
    return np.asarray(x, dtype=np.int64)


def msb(x):
    # frexp is exact for integers below 2^53
    _, exponent = np.frexp(as_int(x).astype(np.float64))
    return as_int(exponent) - 1


def rcp_table():
    i = np.arange(129, dtype=np.int64)
    # floor(2^24 / (128 + i) + 1/2) in integers
    return (2 * (1 << 24) + (128 + i)) // (2 * (128 + i))


RCP_T = rcp_table()


def rcp(m):
    m = as_int(m)
    i = (m >> 8) & 0x7F
    g = m & 0xFF
    t0 = RCP_T[i]
    t1 = RCP_T[i + 1]
    return t0 - (((t0 - t1) * g + 128) >> 8)


def norm(x):
    x = as_int(x)
    e = msb(x)
    up = np.left_shift(x, np.maximum(15 - e, 0))
    down = np.right_shift(x, np.maximum(e - 15, 0))
    return np.where(e <= 15, up, down)


def ratio(d, s):
    d = as_int(d)
    s = as_int(s)
    e = msb(s)
    r = rcp(norm(s))
    return (d * r + np.left_shift(1, e + 2)) >> (e + 3)


def lut_interp(table, index, round_shift, fraction_bits=8):
    table = as_int(table)
    index = as_int(index)
    k = index >> fraction_bits
    f = index & ((1 << fraction_bits) - 1)
    lo = table[k]
    hi = table[k + 1]
    return ((1 << fraction_bits) * lo + (hi - lo) * f + (1 << (round_shift - 1))) >> round_shift


def sigma(level, noise):
    return np.maximum(lut_interp(noise, level, 8), SIGMA_MIN)


def sigma16(level, noise):
    """Noise profile at a 12.4 level, unsigned 8.8 DN before the clamp"""
    return lut_interp(noise, level, 8, 12)


def range_weight(v, range_lut):
    v = as_int(v)
    range_lut = as_int(range_lut)
    inside = lut_interp(range_lut, np.minimum(v, 4095), 4)
    return np.where(v >= 4096, 16 * range_lut[16], inside)


def motion_table(motion_lut):
    return np.concatenate([as_int(motion_lut), np.zeros(1, dtype=np.int64)])


def alpha_of(t, motion_lut):
    """Reference weight in 1/4096 at a motion index with four fraction bits"""
    t = as_int(t)
    table = motion_table(motion_lut)
    value = lut_interp(table, np.minimum(t, MOTION_INDEX_END - 1), 8, 12)
    return np.where(t >= MOTION_INDEX_END, 0, value)


def weighted_mean(st, sw, center):
    """Filtered pixel S in 12.4 DN, truncated"""
    st = as_int(st)
    sw = as_int(sw)
    safe = np.where(sw > 0, sw, 1)
    e = msb(safe)
    mean = (st * rcp(norm(safe))) >> (e + 13)
    return np.where(sw > 0, np.minimum(S_MAX, mean), 16 * as_int(center))


def rounded(s):
    """12-bit pixel of a 12.4 filtered pixel"""
    return (as_int(s) + 8) >> 4


def spatial_from_taps(center, taps, cfg):
    """center: array of pixels, taps: sequence of 25 arrays in tap order"""
    center = as_int(center)
    if not cfg["spatial_en"]:
        return 16 * center
    s = sigma(center, cfg["noise"])
    e = msb(s)
    r = rcp(norm(s))
    half = np.left_shift(1, e + 2)
    sw = np.zeros_like(center)
    st = np.zeros_like(center)
    for index in range(SPATIAL_N):
        t = as_int(taps[index])
        v = (np.abs(t - center) * r + half) >> (e + 3)
        w = int(cfg["spatial_w"][index]) * range_weight(v, cfg["range"])
        sw += w
        st += w * t
    return weighted_mean(st, sw, center)


def spatial_filter(image, cfg):
    image = as_int(image)
    height, width = image.shape
    padded = np.pad(image, 4, mode="reflect")
    taps = []
    for i in range(-2, 3):
        for j in range(-2, 3):
            taps.append(padded[4 + 2 * i:4 + 2 * i + height, 4 + 2 * j:4 + 2 * j + width])
    return spatial_from_taps(image, taps, cfg)


def motion_index(s, ref, noise):
    """Blend index v with four fraction bits, from a 12.4 filtered pixel, distances
    in 1/32 DN and an 8.8 sigma"""
    centered = 2 * as_int(s) + 1
    d = np.abs(32 * as_int(ref) - centered)
    sig = np.maximum(sigma16(s, noise), SIGMA16_MIN)
    e = msb(sig)
    r = rcp(norm(sig))
    return (d * r + np.left_shift(1, e - 1)) >> e


def blend(s, ref, cfg, gate):
    """s: filtered pixels in 12.4, gate: True where alpha is forced to zero.
    Returns (out, fallback mask)"""
    s = as_int(s)
    ref = as_int(ref)
    t = motion_index(s, ref, cfg["noise"]) >> cfg["motion_shift"]
    fallback = t >= MOTION_INDEX_END
    alpha = alpha_of(t, cfg["motion"])
    alpha = np.where(gate, 0, alpha)
    centered = 2 * s + 1
    out = (4096 * centered + alpha * (32 * ref - centered) + (1 << 16)) >> 17
    return out, fallback & ~gate


# MOTION SEARCH

def proxy(image):
    image = as_int(image)
    return image[0::2, 0::2] + image[0::2, 1::2] + image[1::2, 0::2] + image[1::2, 1::2]


def candidates(search_range):
    return [(dy, dx) for dy in range(-search_range, search_range + 1)
            for dx in range(-search_range, search_range + 1)]


def block_grid(height, width):
    return (height // 2 + 3) // 4, (width // 2 + 3) // 4


def motion_search(current, reference, search_range, zero_bias, force_zero):
    """Returns (dy, dx, best_sad) per block, vectors in proxy pixels"""
    pc = proxy(current)
    pr = proxy(reference)
    hp, wp = pc.shape
    rows, cols = block_grid(2 * hp, 2 * wp)
    k = np.arange(rows)
    j = np.arange(cols)
    row_end = np.minimum(4 * k + 3, hp - 1)
    col_end = np.minimum(4 * j + 3, wp - 1)
    cand = candidates(search_range)
    sads = np.zeros((len(cand), rows, cols), dtype=np.int64)
    excluded = np.zeros((len(cand), rows, cols), dtype=bool)
    for index, (dy, dx) in enumerate(cand):
        shifted = np.zeros_like(pc)
        y0, y1 = max(0, -dy), min(hp, hp - dy)
        x0, x1 = max(0, -dx), min(wp, wp - dx)
        shifted[y0:y1, x0:x1] = pr[y0 + dy:y1 + dy, x0 + dx:x1 + dx]
        diff = np.zeros((rows * 4, cols * 4), dtype=np.int64)
        diff[:hp, :wp] = np.abs(pc - shifted)
        sads[index] = diff.reshape(rows, 4, cols, 4).sum(axis=(1, 3))
        out_rows = (4 * k + dy < 0) | (row_end + dy > hp - 1)
        out_cols = (4 * j + dx < 0) | (col_end + dx > wp - 1)
        excluded[index] = out_rows[:, None] | out_cols[None, :]
    return choose_vector(sads, excluded, cand, zero_bias, force_zero)


def choose_vector(sads, excluded, cand, zero_bias, force_zero):
    """sads and excluded: (candidate, block row, block col), candidates in raster order"""
    zero = cand.index((0, 0))
    excluded = excluded.copy()
    excluded[zero] = True
    zero_sad = sads[zero]
    big = np.int64(1) << 40
    others = np.where(excluded, big, sads)
    best = np.argmin(others, axis=0)
    best_sad = np.take_along_axis(others, best[None], axis=0)[0]
    take = (best_sad < big) & (best_sad + zero_bias < zero_sad) & (not force_zero)
    cand_dy = np.array([c[0] for c in cand])
    cand_dx = np.array([c[1] for c in cand])
    dy = np.where(take, cand_dy[best], 0)
    dx = np.where(take, cand_dx[best], 0)
    chosen_sad = np.where(take, best_sad, zero_sad)
    return dy, dx, chosen_sad


def compensate(reference, dy, dx):
    """Reference pixel at (y + 2dy, x + 2dx) for the block of every pixel"""
    height, width = reference.shape
    y = np.arange(height)[:, None]
    x = np.arange(width)[None, :]
    vy = 2 * dy[y // 8, x // 8]
    vx = 2 * dx[y // 8, x // 8]
    ry = np.clip(y + vy, 0, height - 1)
    rx = np.clip(x + vx, 0, width - 1)
    return as_int(reference)[ry, rx]


def flag_footprint(input_flags):
    height = len(input_flags)
    out = np.zeros(height, dtype=bool)
    for r in np.nonzero(input_flags)[0]:
        out[max(0, r - 4):min(height, r + 5)] = True
    return out


def poisoned_block_rows(ref_bad, search_range):
    height = len(ref_bad)
    rows, _ = block_grid(height, 16)
    poisoned = np.zeros(rows, dtype=bool)
    for k in range(rows):
        lo = max(0, 8 * k - 2 * search_range)
        hi = min(height - 1, 8 * k + 7 + 2 * search_range)
        poisoned[k] = bool(np.any(ref_bad[lo:hi + 1]))
    return poisoned


# FRAME PIPELINE

class FrameResult:
    pass


def process_frame(current, input_flags, cfg, reference, ref_bad, search_range):
    """One legal frame: current image, per-row input flags, the frame context,
    and (when REF_PRESENT) the reference as read and its per-row bad bits."""
    current = as_int(current)
    height, width = current.shape
    rows, cols = block_grid(height, width)
    res = FrameResult()
    res.spatial = spatial_filter(current, cfg)
    res.out_flags = flag_footprint(input_flags)
    res.dy = np.zeros((rows, cols), dtype=np.int64)
    res.dx = np.zeros((rows, cols), dtype=np.int64)
    res.best_sad = np.zeros((rows, cols), dtype=np.int64)
    res.poisoned = np.zeros(rows, dtype=bool)
    res.searched = bool(cfg["ref_present"])
    res.fallback = 0
    res.sad_count = 0
    res.sad_sum = 0
    res.out = rounded(res.spatial)
    res.ref_mc = None

    if cfg["ref_present"]:
        valid = bool(cfg["ref_valid"])
        force_zero = bool(cfg["force_zero"]) or not valid
        dy, dx, best = motion_search(current, reference, search_range, cfg["zero_bias"], force_zero)
        res.dy, res.dx, res.best_sad = dy, dx, best
        if valid:
            res.poisoned = poisoned_block_rows(ref_bad, search_range)

    if cfg["ref_valid"]:
        counted = ~res.poisoned
        res.sad_count = int(counted.sum()) * cols
        res.sad_sum = int(res.best_sad[counted].sum())
        res.ref_mc = compensate(reference, res.dy, res.dx)
        y = np.arange(height)
        gate_rows = res.out_flags | res.poisoned[y // 8]
        gate = np.repeat(gate_rows[:, None], width, axis=1)
        res.out, fallback = blend(res.spatial, res.ref_mc, cfg, gate)
        res.fallback = int(fallback.sum())
    return res


# MEMORY LAYOUT

def stride_beats(width):
    return (12 * width + 127) // 128


def pack_rows(image):
    """Rows of RAW12 little-endian beats: array (H, S, 16) of bytes"""
    image = as_int(image)
    height, width = image.shape
    pair = image[:, 0::2] | (image[:, 1::2] << 12)
    data = np.stack([pair & 0xFF, (pair >> 8) & 0xFF, (pair >> 16) & 0xFF], axis=2)
    data = data.reshape(height, -1).astype(np.uint8)
    stride = stride_beats(width)
    out = np.zeros((height, stride * AXI_BYTES), dtype=np.uint8)
    out[:, :data.shape[1]] = data
    return out.reshape(height, stride, AXI_BYTES)


def unpack_rows(beats, width):
    height = beats.shape[0]
    data = beats.reshape(height, -1)[:, :width * 3 // 2].astype(np.int64)
    data = data.reshape(height, width // 2, 3)
    pair = data[:, :, 0] | (data[:, :, 1] << 8) | (data[:, :, 2] << 16)
    image = np.zeros((height, width), dtype=np.int64)
    image[:, 0::2] = pair & 0xFFF
    image[:, 1::2] = pair >> 12
    return image


def beat_value(beat_bytes):
    return int.from_bytes(bytes(beat_bytes), "little")


# FRAME CONTEXT

def field_layout(fields):
    """(name, lsb, width or (count, width)) of fields packed upwards from bit 0, and the total width"""
    layout = []
    lsb = 0
    for name, size in fields:
        layout.append((name, lsb, size))
        lsb += size[0] * size[1] if isinstance(size, tuple) else size
    return layout, lsb


def pack_fields(layout, cfg):
    value = 0
    for name, lsb, size in layout:
        if isinstance(size, tuple):
            count, entry = size
            for index in range(count):
                value |= (int(cfg[name][index]) & ((1 << entry) - 1)) << (lsb + index * entry)
        else:
            value |= (int(cfg[name]) & ((1 << size) - 1)) << lsb
    return value


def cfg_layout(addr_width):
    """(name, lsb, width) of every field of one context"""
    fields = [("width", WIDTH_W), ("height", HEIGHT_W), ("phase", 2), ("spatial_en", 1),
              ("temporal_en", 1), ("force_zero", 1), ("scene_cut", 1), ("motion_shift", SHIFT_W),
              ("zero_bias", BIAS_W), ("seq", FSEQ_W), ("ref_present", 1), ("ref_valid", 1),
              ("missing_sof", 1), ("base0", addr_width), ("base1", addr_width),
              ("spatial_w", (SPATIAL_N, 8)), ("noise", (NOISE_N, 12)), ("range", (RANGE_N, 8)),
              ("motion", (MOTION_N, 8))]
    return field_layout(fields)


def cfg_pack(cfg, addr_width=32):
    return pack_fields(cfg_layout(addr_width)[0], cfg)


def cfg_width(addr_width=32):
    return cfg_layout(addr_width)[1]


def default_cfg():
    return {
        "width": 0, "height": 0, "phase": 0, "spatial_en": 1, "temporal_en": 1,
        "force_zero": 0, "scene_cut": 0, "motion_shift": 0, "zero_bias": 0, "seq": 0,
        "ref_present": 0, "ref_valid": 0, "missing_sof": 0, "base0": 0, "base1": 0,
        "spatial_w": [0] * SPATIAL_N, "noise": [0] * NOISE_N, "range": [0] * RANGE_N,
        "motion": [0] * MOTION_N,
    }


# REGISTERS

def register_masks(addr_width):
    masks = {
        REG_CTRL: 0xF, REG_GEOMETRY: 0x1FFF3FFF, REG_BAYER: 0x3, REG_MOTION: 0x7,
        REG_ZERO_BIAS: 0x3FFFF, REG_REF_BASE0_LO: 0xFFFFFFF0, REG_REF_BASE1_LO: 0xFFFFFFF0,
        REG_REF_BASE0_HI: (1 << max(0, addr_width - 32)) - 1,
        REG_REF_BASE1_HI: (1 << max(0, addr_width - 32)) - 1,
        REG_IRQ_ENABLE: 0x3,
    }
    for index in range(SPATIAL_N):
        masks[REG_SPATIAL_BASE + 4 * index] = 0xFF
    for index in range(NOISE_N):
        masks[REG_NOISE_BASE + 4 * index] = 0xFFF
    for index in range(RANGE_N):
        masks[REG_RANGE_BASE + 4 * index] = 0xFF
    for index in range(MOTION_N):
        masks[REG_MOTION_BASE + 4 * index] = 0xFF
    return masks


STATUS_REGISTERS = {REG_IRQ_STATUS, REG_ERR_STATUS, REG_STATUS, REG_FRAME_COUNT,
                    REG_FRAME_STATUS, REG_STAT_FALLBACK, REG_STAT_SAD_CNT, REG_STAT_SAD_LO,
                    REG_STAT_SAD_HI, REG_STAT_SAD_MEAN}
READ_ONLY = {REG_ID, REG_STATUS, REG_FRAME_COUNT, REG_FRAME_STATUS, REG_STAT_FALLBACK,
             REG_STAT_SAD_CNT, REG_STAT_SAD_LO, REG_STAT_SAD_HI, REG_STAT_SAD_MEAN}


class Registers:
    def __init__(self, addr_width):
        self.addr_width = addr_width
        self.masks = register_masks(addr_width)
        self.reset()

    def reset(self):
        self.value = {addr: 0 for addr in self.masks}
        self.value[REG_CTRL] = CTRL_SPATIAL_EN | CTRL_TEMPORAL_EN
        self.irq_status = 0
        self.err_status = 0
        self.frame_count = 0
        self.frame_status = 0
        self.fallback = 0
        self.sad_count = 0
        self.sad_sum = 0

    def write(self, addr, data):
        addr &= 0xFFC
        if addr in self.masks:
            self.value[addr] = data & self.masks[addr]
        elif addr == REG_IRQ_STATUS:
            self.irq_status &= ~data & 0x3
        elif addr == REG_ERR_STATUS:
            self.err_status &= ~data & 0x7F

    def read(self, addr):
        addr &= 0xFFC
        if addr in self.masks:
            return self.value[addr]
        sad_mean = self.sad_sum // self.sad_count if self.sad_count else 0
        fixed = {
            REG_ID: STN_ID_VALUE,
            REG_IRQ_STATUS: self.irq_status,
            REG_ERR_STATUS: self.err_status,
            REG_STATUS: 0,
            REG_FRAME_COUNT: self.frame_count & 0xFFFFFFFF,
            REG_FRAME_STATUS: self.frame_status,
            REG_STAT_FALLBACK: self.fallback,
            REG_STAT_SAD_CNT: self.sad_count,
            REG_STAT_SAD_LO: self.sad_sum & 0xFFFFFFFF,
            REG_STAT_SAD_HI: (self.sad_sum >> 32) & 0xFF,
            REG_STAT_SAD_MEAN: sad_mean & 0xFFFFFFFF,
        }
        return fixed.get(addr, 0)

    def error(self, bit):
        self.err_status |= 1 << bit
        self.irq_status |= 2

    def base(self, index):
        lo = self.value[REG_REF_BASE0_LO + 8 * index]
        hi = self.value[REG_REF_BASE0_HI + 8 * index]
        return ((hi << 32) | lo) & ((1 << self.addr_width) - 1) & ~0xF

    def snapshot(self):
        ctrl = self.value[REG_CTRL]
        geometry = self.value[REG_GEOMETRY]
        cfg = default_cfg()
        cfg.update({
            "width": geometry & 0x3FFF,
            "height": (geometry >> 16) & 0x1FFF,
            "phase": self.value[REG_BAYER] & 3,
            "spatial_en": ctrl & 1,
            "temporal_en": (ctrl >> 1) & 1,
            "force_zero": (ctrl >> 2) & 1,
            "scene_cut": (ctrl >> 3) & 1,
            "motion_shift": self.value[REG_MOTION],
            "zero_bias": self.value[REG_ZERO_BIAS],
            "base0": self.base(0),
            "base1": self.base(1),
            "spatial_w": [self.value[REG_SPATIAL_BASE + 4 * i] for i in range(SPATIAL_N)],
            "noise": [self.value[REG_NOISE_BASE + 4 * i] for i in range(NOISE_N)],
            "range": [self.value[REG_RANGE_BASE + 4 * i] for i in range(RANGE_N)],
            "motion": [self.value[REG_MOTION_BASE + 4 * i] for i in range(MOTION_N)],
        })
        self.value[REG_CTRL] = ctrl & ~CTRL_SCENE_CUT
        return cfg


def geometry_legal(cfg, build):
    width, height = cfg["width"], cfg["height"]
    return (MIN_WIDTH <= width <= build["MAX_WIDTH"] and width % 4 == 0
            and MIN_HEIGHT <= height <= build["MAX_HEIGHT"] and height % 2 == 0)


def same_setup(a, b):
    keys = ("width", "height", "phase", "base0", "base1")
    return all(a[key] == b[key] for key in keys)


# TRANSACTION-LEVEL MODEL

class ModelError(Exception):
    pass


class Frame:
    def __init__(self, number, cfg):
        self.number = number
        self.cfg = cfg
        self.width = cfg["width"]
        self.height = cfg["height"]
        self.image = np.zeros((self.height, self.width), dtype=np.int64)
        self.flags = np.zeros(self.height, dtype=bool)
        self.errors = 0
        self.row = 0
        self.col = 0
        self.result = None
        self.complete = False
        self.partial = False
        self.reference_frame = None
        if cfg["missing_sof"]:
            self.flags[:] = True


class TnrModel:
    """Ports-level model of the block. Feed it the stimulus events in order;
    it builds the expected output beats, memory and register values."""

    PIXEL_BITS = 12                  # output pixel width in tdata

    def __init__(self, build=None):
        self.build = dict(DEFAULT_BUILD)
        self.build.update(build or {})
        self.ppc = self.build["PIXELS_PER_CLOCK"]
        self.search_range = self.build["SEARCH_RANGE"]
        self.regs = Registers(self.build["ADDR_WIDTH"])
        self.expect = []                 # (data, tuser, tlast) or "X" or "D"
        self.memory = {}                 # beat address -> [value, certain]
        self.read_counts = {}            # beat address -> reads so far
        self.read_unsure = set()         # beat addresses with an unknown read count
        self.write_counts = {}
        self.write_unsure = set()
        self.read_inject = {}            # address -> occurrence
        self.write_inject = {}
        self.frames = []                 # every legal frame, for targets and reports
        self.vectors = []                # (global block row, col, dy, dx, poisoned)
        self.global_block_row = 0
        self.reads_fired = []
        self.writes_fired = []
        self.quiet = True
        self.reset_state()

    # STATE
    def reset_state(self):
        self.regs.reset()
        self.mode = "idle"               # idle, frame, drop, discard
        self.frame = None
        self.frame_number = 0
        self.previous = None             # last legal frame since reset
        self.dropped_since = False
        self.buffers = [None, None]      # per buffer: frame that last wrote it
        self.since_drain = []

    # EVENTS
    def inject_read(self, addr, occurrence):
        self.read_inject[addr & ~0xF] = occurrence

    def inject_write(self, addr, occurrence):
        self.write_inject[addr & ~0xF] = occurrence

    def write(self, addr, data):
        self.regs.write(addr, data)

    def read(self, addr):
        addr &= 0xFFC
        if addr in STATUS_REGISTERS and not self.quiet:
            raise ModelError("read of 0x%03X depends on timing: drain first" % addr)
        return self.regs.read(addr)

    def drain(self):
        if self.mode != "idle":
            raise ModelError("drain while the ingress is inside a frame (%s)" % self.mode)
        self.expect.append("D")
        self.since_drain = []
        self.quiet = True

    def reset(self):
        if self.frame is not None:
            self.finish_partial(self.frame)
            self.forget_frame(self.frame)
        for frame in self.since_drain:
            self.forget_frame(frame)
        if self.previous is not None:
            self.forget_reads(self.previous)
        self.expect.append("X")
        self.reset_state()
        self.quiet = True

    def end(self):
        if self.mode != "idle":
            raise ModelError("end while the ingress is inside a frame (%s)" % self.mode)
        if self.previous is not None:
            self.forget_reads(self.previous)
        for addr, want in self.read_inject.items():
            if self.read_counts.get(addr, 0) < want:
                raise ModelError("read error at 0x%X never fires on a counted read" % addr)
        for addr, want in self.write_inject.items():
            if self.write_counts.get(addr, 0) < want:
                raise ModelError("write error at 0x%X never fires on a counted write" % addr)

    def beat(self, pixels, tuser, tlast):
        self.quiet = False
        if self.mode == "drop":
            if not tuser:
                return
            self.mode = "idle"
        if self.mode == "discard":
            if tuser:
                self.mode = "frame" if self.frame is not None else "idle"
            else:
                if tlast:
                    self.mode = "frame" if self.frame is not None else "idle"
                return
        if self.mode == "frame" and tuser:
            self.early_sof()
        if self.mode == "idle":
            if not self.start_frame(missing=not tuser):
                return
        self.take_pixels(pixels, tlast)

    # INGRESS
    def start_frame(self, missing):
        cfg = self.regs.snapshot()
        if not geometry_legal(cfg, self.build):
            self.mode = "drop"
            self.dropped_since = True
            self.regs.error(ERR_CONFIG)
            return False
        previous = self.previous.cfg if self.previous is not None else None
        reconfigured = previous is None or not same_setup(cfg, previous)
        if reconfigured and self.previous is not None:
            self.forget_reads(self.previous)
        cfg["seq"] = self.frame_number % 16
        cfg["missing_sof"] = int(missing)
        cfg["ref_present"] = int(not reconfigured)
        cfg["ref_valid"] = int(not reconfigured and not self.dropped_since and cfg["temporal_en"]
                               and not cfg["scene_cut"] and not missing)
        frame = Frame(self.frame_number, cfg)
        frame.reference_frame = self.previous if not reconfigured else None
        if missing:
            frame.errors |= 1 << ERR_MISSING_SOF
            self.regs.error(ERR_MISSING_SOF)
        self.frame = frame
        self.frame_number += 1
        self.dropped_since = False
        self.mode = "frame"
        return True

    def take_pixels(self, pixels, tlast):
        frame = self.frame
        count = len(pixels)
        frame.image[frame.row, frame.col:frame.col + count] = pixels
        frame.col += count
        if tlast and frame.col < frame.width:
            frame.flags[frame.row] = True
            self.line_error(ERR_SHORT_LINE)
            self.next_row()
        elif frame.col == frame.width:
            if not tlast:
                frame.flags[frame.row] = True
                self.line_error(ERR_LONG_LINE)
                self.next_row()
                self.mode = "discard"
            else:
                self.next_row()

    def line_error(self, bit):
        self.frame.errors |= 1 << bit
        self.regs.error(bit)

    def next_row(self):
        frame = self.frame
        frame.row += 1
        frame.col = 0
        if frame.row == frame.height:
            self.finish_frame(frame)
            self.frame = None
            self.mode = "idle"

    def early_sof(self):
        frame = self.frame
        frame.flags[frame.row:] = True
        self.line_error(ERR_EARLY_SOF)
        self.finish_frame(frame)
        self.frame = None
        self.mode = "idle"

    # FRAME COMPLETION
    def read_reference(self, frame):
        """Reads the previous frame's buffer as this frame's reference"""
        source = frame.reference_frame
        if source is None:
            return None, None
        stored = source.stored
        beats = stored.copy()
        bad = source.bad_rows.copy()
        base = source.buffer_base
        stride = stride_beats(source.width)
        for y in range(source.height):
            for b in range(stride):
                addr = base + AXI_BYTES * (stride * y + b)
                count = self.read_counts.get(addr, 0) + 1
                self.read_counts[addr] = count
                want = self.read_inject.get(addr)
                if want is None:
                    continue
                if addr in self.read_unsure and want >= count:
                    raise ModelError("read error at 0x%X can be reached by a speculative read" % addr)
                if want == count:
                    beats[y, b, :] = 0
                    bad[y] = True
                    self.regs.error(ERR_READ)
                    self.reads_fired.append((addr, frame.number, y))
        return unpack_rows(beats, source.width), bad

    def finish_frame(self, frame):
        frame.complete = True
        self.compute(frame)
        self.emit(frame, frame.height)
        self.store(frame)
        self.latch(frame)
        self.previous = frame
        self.since_drain.append(frame)

    def finish_partial(self, frame):
        """Frame cut by a reset: only rows whose input is complete can leave"""
        self.compute(frame)
        self.emit(frame, max(0, frame.row - (LINE_DELAY - 1)))
        frame.partial = True
        self.frames.append(frame)

    def compute(self, frame):
        cfg = frame.cfg
        reference, ref_bad = (None, None)
        if cfg["ref_present"]:
            reference, ref_bad = self.read_reference(frame)
        frame.reference = reference
        frame.ref_bad = ref_bad
        frame.result = process_frame(frame.image, frame.flags, cfg, reference, ref_bad,
                                     self.search_range)
        res = frame.result
        valid = bool(cfg["ref_valid"])
        rows, cols = res.dy.shape
        for k in range(rows):
            for j in range(cols):
                poisoned = int(valid and res.poisoned[k])
                self.vectors.append((self.global_block_row + k, j, 2 * int(res.dy[k, j]),
                                     2 * int(res.dx[k, j]), poisoned))
        self.global_block_row += rows

    def pixel_word(self, frame, y, x):
        return int(frame.result.out[y, x])

    def emit(self, frame, rows):
        ppc = self.ppc
        for y in range(rows):
            for x in range(0, frame.width, ppc):
                data = 0
                for i in range(ppc):
                    data |= self.pixel_word(frame, y, x + i) << (self.PIXEL_BITS * i)
                first = int(y == 0 and x == 0)
                last = int(x + ppc == frame.width)
                self.expect.append((data, first, last))

    def store(self, frame):
        buffer = frame.number % 2
        cfg = frame.cfg
        base = cfg["base%d" % buffer]
        stored = pack_rows(frame.result.out)
        stride = stored.shape[1]
        bad = frame.result.out_flags.copy()
        for y in range(frame.height):
            for b in range(stride):
                addr = base + AXI_BYTES * (stride * y + b)
                self.memory[addr] = [beat_value(stored[y, b]), True]
                count = self.write_counts.get(addr, 0) + 1
                self.write_counts[addr] = count
                want = self.write_inject.get(addr)
                if want is None:
                    continue
                if addr in self.write_unsure and want >= count:
                    raise ModelError("write error at 0x%X has an unknown occurrence" % addr)
                if want == count:
                    bad[y] = True
                    frame.errors |= 1 << ERR_WRITE
                    self.regs.error(ERR_WRITE)
                    self.writes_fired.append((addr, frame.number, y))
        frame.stored = stored
        frame.bad_rows = bad
        frame.buffer = buffer
        frame.buffer_base = base
        self.buffers[buffer] = frame

    def latch(self, frame):
        res = frame.result
        cfg = frame.cfg
        status = frame.errors & 0x2F
        if cfg["ref_valid"]:
            status |= 1 << FST_BLENDED
            if res.poisoned.any():
                status |= 1 << FST_REF_POISONED
        frame.status = status
        self.regs.frame_status = status
        self.regs.frame_count += 1
        self.regs.fallback = res.fallback
        self.regs.sad_count = res.sad_count
        self.regs.sad_sum = res.sad_sum
        self.regs.irq_status |= 1
        self.frames.append(frame)

    # UNCERTAINTY AROUND RESETS AND FLUSHES
    def frame_addresses(self, frame):
        cfg = frame.cfg
        base = cfg["base%d" % (frame.number % 2)]
        stride = stride_beats(frame.width)
        return [base + AXI_BYTES * i for i in range(stride * frame.height)]

    def forget_reads(self, frame):
        # A speculative fetch of this frame's buffer may have run any distance.
        for addr in self.frame_addresses(frame):
            self.read_unsure.add(addr)

    def forget_frame(self, frame):
        for addr in self.frame_addresses(frame):
            self.write_unsure.add(addr)
            if addr in self.memory:
                self.memory[addr][1] = False
        if frame.reference_frame is not None:
            self.forget_reads(frame.reference_frame)

    # RESULTS
    def memory_expect(self):
        return sorted((addr, value) for addr, (value, certain) in self.memory.items() if certain)
