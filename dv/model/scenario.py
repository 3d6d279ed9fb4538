import importlib.util
import os
import zlib

import numpy as np

import stn_model as m

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

DEFAULT_PLUSARGS = {
    "rd_lat_min": 50, "rd_lat_max": 300, "wr_stall_pct": 30, "aw_stall_pct": 0,
    "b_lat_min": 1, "b_lat_max": 20, "sink_stall_pct": 0, "src_seed": 1, "mem_seed": 2,
    "sink_seed": 3, "watchdog": 200000,
}

# Events for timed accesses and their stim.txt names: the first presentation of an input beat,
# its acceptance, the acceptance of a frame's last output beat and the rise of either interrupt
# pin (which needs its IRQ_ENABLE bit).
TIMED_EVENTS = {"present": "PRES", "accept": "ACC", "out_end": "OEND", "irq_done": "IRQD",
                "irq_error": "IRQE"}

BASE0 = 0x00010000
BASE1 = 0x00080000


# REGISTER PROFILES

def noise_knots(read_noise=2.0, gain=0.25):
    levels = 256.0 * np.arange(m.NOISE_N)
    sigma = np.sqrt(read_noise ** 2 + gain * levels)
    return [int(v) for v in np.clip(np.round(16 * sigma), 0, 4095)]


def flat_noise_knots(sigma_dn):
    return [int(round(16 * sigma_dn))] * m.NOISE_N


def range_knots(spread=1.5):
    u = np.arange(m.RANGE_N) / 4.0
    return [int(v) for v in np.round(255 * np.exp(-u * u / (2 * spread * spread)))]


def spatial_weights(spread=3.0):
    weights = []
    for i in range(-2, 3):
        for j in range(-2, 3):
            distance = (2 * i) ** 2 + (2 * j) ** 2
            weights.append(int(round(255 * np.exp(-distance / (2 * spread * spread)))))
    return weights


def motion_knots(peak=192, span=6.0):
    k = np.arange(m.MOTION_N)
    return [int(v) for v in np.round(peak * np.clip(1 - k / span, 0, 1))]


def default_profile():
    return {
        "spatial_w": spatial_weights(),
        "noise": noise_knots(),
        "range": range_knots(),
        "motion": motion_knots(),
    }


# SCENES

class Scenes:
    def __init__(self, rng):
        self.rng = rng

    def texture(self, height, width, mean=2048, amplitude=900, smooth=2):
        field = self.rng.standard_normal((height + 8 * smooth, width + 8 * smooth))
        kernel = np.exp(-np.arange(-3 * smooth, 3 * smooth + 1) ** 2 / (2.0 * smooth * smooth))
        kernel /= kernel.sum()
        field = np.apply_along_axis(lambda v: np.convolve(v, kernel, mode="same"), 0, field)
        field = np.apply_along_axis(lambda v: np.convolve(v, kernel, mode="same"), 1, field)
        field = field[4 * smooth:4 * smooth + height, 4 * smooth:4 * smooth + width]
        field = field / (field.std() + 1e-9)
        return np.clip(np.round(mean + amplitude * field / 2.5), 0, 4095).astype(np.int64)

    def flat(self, height, width, level):
        return np.full((height, width), level, dtype=np.int64)

    def noisy(self, image, sigma_dn):
        noise = self.rng.standard_normal(image.shape) * sigma_dn
        return np.clip(np.round(image + noise), 0, 4095).astype(np.int64)

    def ramp(self, height, width):
        x = np.arange(width)[None, :]
        y = np.arange(height)[:, None]
        return (x * 4095) // (width - 1) + 0 * y


def crop(canvas, top, left, height, width):
    return canvas[top:top + height, left:left + width].copy()


# SCENARIO BUILDER

class Scenario:
    def __init__(self, name):
        self.name = name
        self.build = dict(m.DEFAULT_BUILD)
        self.plusargs = dict(DEFAULT_PLUSARGS)
        self.measure = []
        self.targets = {}
        self.events = []
        self.notes = []
        self.setup = {}

    def rng(self, name):
        return np.random.default_rng(zlib.crc32(("%s/%s" % (self.name, name)).encode()))

    def scenes(self, name):
        return Scenes(self.rng(name))

    # COMMANDS
    def write(self, addr, data):
        self.events.append(("W", addr, data & 0xFFFFFFFF))

    def check(self, addr, mask=0xFFFFFFFF):
        self.events.append(("R", addr, mask))

    def idle(self, cycles):
        self.events.append(("I", cycles))

    def drain(self):
        self.events.append(("D",))

    def reset(self, cycles=4):
        self.events.append(("X", cycles))

    def inject_read(self, addr, occurrence):
        self.events.append(("Q", "RD", addr & ~0xF, occurrence))

    def inject_write(self, addr, occurrence):
        self.events.append(("Q", "WR", addr & ~0xF, occurrence))

    def end(self):
        self.events.append(("E",))

    # TIMED REGISTER ACCESSES
    def write_at(self, event, offset, addr, data, count=0):
        """APB write completing `offset` clocks after the event (see TIMED_EVENTS). count skips
        that many occurrences of the event after this point of the stimulus."""
        self.timed(event, offset, count)
        self.events.append(("T", event, count, offset, "W", addr, data & 0xFFFFFFFF, 0xFFFFFFFF))

    def read_at(self, event, offset, addr, expected, mask=0xFFFFFFFF, count=0):
        self.timed(event, offset, count)
        self.events.append(("T", event, count, offset, "R", addr, expected & mask, mask))

    def write_held(self, offset, addr, data, count=0):
        """APB write completing `offset` clocks after the first presentation of an input beat,
        while the block still holds that beat at the port or in the cycle it takes it. The
        testbench fails when the beat is taken earlier. The write is in the snapshot of a frame
        that the beat starts, because the copy follows the beat's acceptance. count as in
        write_at."""
        if offset < 2:
            raise ValueError("a held write completes 2 clocks after the presentation at the earliest")
        if count < 0:
            raise ValueError("negative occurrence")
        self.events.append(("held", count, offset, addr, data & 0xFFFFFFFF))

    def sink_stalls(self, percent, run=1):
        """Output stalls from this point of the stimulus, as the sink_stall_pct and
        sink_stall_run plusargs"""
        self.events.append(("S", percent, run))

    def background_reads(self, low, high, seed="background"):
        """Read the ID, status and statistics registers every low to high clocks"""
        if not 1 <= low <= high:
            raise ValueError("background read interval %d to %d" % (low, high))
        self.events.append(("G", low, high, zlib.crc32(("%s/%s" % (self.name, seed)).encode()) & 0x7FFFFFFF))

    def stop_background_reads(self):
        self.events.append(("G", 0, 0, 0))

    def check_collision(self, bit):
        """After a drain: outcome of the last timed W1C write of IRQ_STATUS[bit]"""
        self.events.append(("K", bit))

    def check_collision_hits(self, bit, least=1):
        self.events.append(("H", bit, least))

    @staticmethod
    def timed(event, offset, count):
        if event not in TIMED_EVENTS:
            raise ValueError("unknown event %s" % event)
        # The testbench holds back the input beat, or the frame's last output beat, when an
        # access must start before the event
        if event not in ("present", "out_end") and offset < 2:
            raise ValueError("an access timed on %s completes 2 clocks after it at the earliest" % event)
        if count < 0:
            raise ValueError("negative occurrence")

    def beat(self, pixels, tuser=0, tlast=0, gap=0):
        self.events.append(("B", tuple(int(p) for p in pixels), int(tuser), int(tlast), int(gap)))

    # REGISTER PROGRAMS
    def program(self, width, height, phase=0, ctrl=3, motion_shift=2, zero_bias=64,
                base0=BASE0, base1=BASE1, profile=None):
        profile = profile or default_profile()
        self.write(m.REG_GEOMETRY, (height << 16) | width)
        self.write(m.REG_BAYER, phase)
        self.write(m.REG_MOTION, motion_shift)
        self.write(m.REG_ZERO_BIAS, zero_bias)
        self.write(m.REG_REF_BASE0_LO, base0 & 0xFFFFFFFF)
        self.write(m.REG_REF_BASE1_LO, base1 & 0xFFFFFFFF)
        if self.build["ADDR_WIDTH"] > 32:
            self.write(m.REG_REF_BASE0_HI, base0 >> 32)
            self.write(m.REG_REF_BASE1_HI, base1 >> 32)
        self.program_luts(profile)
        self.write(m.REG_CTRL, ctrl)
        self.setup = {"width": width, "height": height, "base0": base0, "base1": base1}

    def program_luts(self, profile):
        for index, value in enumerate(profile["spatial_w"]):
            self.write(m.REG_SPATIAL_BASE + 4 * index, value)
        for index, value in enumerate(profile["noise"]):
            self.write(m.REG_NOISE_BASE + 4 * index, value)
        for index, value in enumerate(profile["range"]):
            self.write(m.REG_RANGE_BASE + 4 * index, value)
        for index, value in enumerate(profile["motion"]):
            self.write(m.REG_MOTION_BASE + 4 * index, value)

    def check_results(self, irq=True):
        """Status and statistics of the last completed frame; call after a drain"""
        self.check(m.REG_STATUS)
        self.check(m.REG_FRAME_COUNT)
        self.check(m.REG_FRAME_STATUS)
        self.check(m.REG_ERR_STATUS)
        if irq:
            self.check(m.REG_IRQ_STATUS)
        self.check(m.REG_STAT_FALLBACK)
        self.check(m.REG_STAT_SAD_CNT)
        self.check(m.REG_STAT_SAD_LO)
        self.check(m.REG_STAT_SAD_HI)
        self.check(m.REG_STAT_SAD_MEAN)

    def clear_status(self):
        self.write(m.REG_ERR_STATUS, 0x7F)
        self.write(m.REG_IRQ_STATUS, 0x3)

    # STREAM
    def frame(self, image, gap=0, row_gap=0, rng=None, tuser=True, short=None, long=None,
              stop=None, hooks=None):
        """One frame of beats. gap: idle cycles after every beat, or (percent,
        longest) for random blanking drawn from rng. short: {row: beats sent},
        long: {row: (extra beats, whether the last extra beat has tlast)},
        stop: (row, beats) ends the frame early, hooks: {row: function} runs
        before the row is sent."""
        ppc = self.build["PIXELS_PER_CLOCK"]
        height, width = image.shape
        count = width // ppc
        short = short or {}
        long = long or {}
        hooks = hooks or {}
        for y in range(height):
            if y in hooks:
                hooks[y]()
            sent = count
            if stop is not None and y == stop[0]:
                sent = stop[1]
            elif y in short:
                sent = short[y]
            for index in range(sent):
                last = index == sent - 1
                tlast = last and (y not in long) and (stop is None or y != stop[0])
                idle = self.gap_value(gap, rng) + (row_gap if last else 0)
                self.beat(image[y, index * ppc:(index + 1) * ppc],
                          tuser=tuser and y == 0 and index == 0, tlast=tlast, gap=idle)
            if y in long:
                extra, ends = long[y]
                for index in range(extra):
                    self.beat([0xABC] * ppc, tlast=ends and index == extra - 1,
                              gap=self.gap_value(gap, rng))
            if stop is not None and y == stop[0]:
                return

    def moving_frames(self, count, height, width, steps, noise=20, seed="scene",
                      amplitude=900, margin=16, smooth=2):
        """Frames of one texture moved by steps[n] (Bayer pixels) from frame n - 1"""
        scenes = self.scenes(seed)
        canvas = scenes.texture(height + 2 * margin, width + 2 * margin, amplitude=amplitude,
                                smooth=smooth)
        frames = []
        top, left = 0, 0
        for index in range(count):
            if index > 0:
                step = steps[(index - 1) % len(steps)]
                top, left = top + step[0], left + step[1]
            if abs(top) > margin or abs(left) > margin:
                raise ValueError("motion leaves the canvas")
            image = crop(canvas, margin + top, margin + left, height, width)
            frames.append(scenes.noisy(image, noise) if noise else image)
        return frames

    def model_output(self):
        """Output of the last frame sent so far, as the model computes it"""
        model = m.TnrModel(self.build)
        for event in self.events:
            if event[0] == "Q":
                (model.inject_read if event[1] == "RD" else model.inject_write)(event[2], event[3])
        for event in self.events:
            if event[0] == "W":
                model.write(event[1], event[2])
            elif event[0] == "B":
                model.beat(event[1], event[2], event[3])
            elif event[0] == "X":
                model.reset()
        return model.frames[-1].result.out.copy()

    @staticmethod
    def gap_value(gap, rng):
        if isinstance(gap, tuple):
            percent, longest = gap
            if rng.integers(100) < percent:
                return int(rng.integers(1, longest + 1))
            return 0
        return gap

    # ADDRESSES
    def beat_address(self, buffer, row, beat=0, width=None, base=None):
        width = width or self.setup["width"]
        if base is None:
            base = self.setup["base%d" % buffer]
        return base + 16 * (m.stride_beats(width) * row + beat)


# CASE FILES
def load_module(path):
    name = "case_" + os.path.splitext(os.path.basename(path))[0]
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def load_case(name):
    """A scenario of dv/tests/cases, for a case that builds on it"""
    return load_module(os.path.join(CASE_DIR, name + ".py"))
