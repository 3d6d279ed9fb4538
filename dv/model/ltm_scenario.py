#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402
import stn_ltm_model  # noqa: E402
from gen_case import PacedSink, check_held_write, hex_width, merge_expect, paced_line, write_stimulus  # noqa: E402
from hdr_scenario import read_consts  # noqa: E402
from scenario import TIMED_EVENTS, Scenario, Scenes  # noqa: E402
from stn_model import ModelError  # noqa: E402

DEFAULT_BUILD = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096, "MAX_HEIGHT": 4096}
DEFAULT_PLUSARGS = {"sink_stall_pct": 0, "src_seed": 1, "sink_seed": 3, "watchdog": 200000}

C = read_consts(("stn_consts.vh", "stn_ltm_consts.vh"))
REG = {name[len("LTM_REG_"):]: value for name, value in C.items() if name.startswith("LTM_REG_")}
ERR = {name: C["LTM_ERR_" + name] for name in ("SHORT_LINE", "LONG_LINE", "MISSING_SOF", "EARLY_SOF",
                                               "CONFIG")}
ERR_MASK = sum(1 << bit for bit in ERR.values())
IN_BITS = C["LTM_IN_PIX_W"]
OUT_BITS = C["LTM_OUT_PIX_W"]
LINE_ROWS = C["LTM_LEAD"]
LINE_LAT = sum(C["LTM_%s_LAT" % name] for name in ("ING", "ROW_READY", "RING_RD", "LUMA", "COLLAPSE0",
                                                   "GAIN", "OUT"))
STOP = 1 << C["LTM_LOG_FRAC"]
HIST_BINS = C["LTM_HIST_BINS"]
TONE_N = C["LTM_TONE_N"]
DETAIL_N = C["LTM_DETAIL_N"]
TABLES = {"tone": (REG["TONE_BASE"], TONE_N, 0x3FFFF),
          "detail0": (REG["DETAIL0_BASE"], DETAIL_N, 0xFFFF),
          "detail1": (REG["DETAIL1_BASE"], DETAIL_N, 0xFFFF),
          "detail2": (REG["DETAIL2_BASE"], DETAIL_N, 0xFFFF)}
STAT_REGISTERS = [REG["FRAME_COUNT"], REG["FRAME_STATUS"], REG["STAT_LIMITED"], REG["STAT_CLAMPED"],
                  REG["STAT_FLAGGED"]] + [REG["HIST_BASE"] + 4 * k for k in range(HIST_BINS)]
STATUS_REGISTERS = [REG["IRQ_STATUS"], REG["ERR_STATUS"], REG["STATUS"]] + STAT_REGISTERS
W1C_REGISTERS = (REG["IRQ_STATUS"], REG["ERR_STATUS"])


# REGISTERS
def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class LtmRegisters:
    """Register file as the interface specification gives it"""

    WRITABLE = {REG["GEOMETRY"]: (0x1FFF3FFF, 0), REG["LUMA_TOP"]: (0x01FF01FF, 0x00400040),
                REG["LUMA_BOTTOM"]: (0x01FF01FF, 0x00400040), REG["GAIN_LIMIT"]: (0xFFFFFFFF, 0x7FFF8000),
                REG["IRQ_ENABLE"]: (0x3, 0)}

    def __init__(self):
        self.masks = dict((addr, mask) for addr, (mask, _) in self.WRITABLE.items())
        for base, count, mask in TABLES.values():
            for k in range(count):
                self.masks[base + 4 * k] = mask
        self.reset()

    def reset(self):
        self.value = {addr: 0 for addr in self.masks}
        for addr, (_, reset) in self.WRITABLE.items():
            self.value[addr] = reset
        self.irq_status = 0
        self.err_status = 0
        self.frame_count = 0
        self.latched = {addr: 0 for addr in STAT_REGISTERS}

    def write(self, addr, data, strobe=0xF):
        addr &= 0xFFC
        lanes = m_strobe(strobe)
        if addr in self.masks:
            self.value[addr] = ((self.value[addr] & ~lanes) | (data & lanes)) & self.masks[addr]
        elif addr == REG["IRQ_STATUS"]:
            self.irq_status &= ~(data & lanes) & 0x3
        elif addr == REG["ERR_STATUS"]:
            self.err_status &= ~(data & lanes) & ERR_MASK

    @staticmethod
    def mapped(addr):
        addr &= 0xFFC
        return (addr in LtmRegisters.WRITABLE or addr in STATUS_REGISTERS or addr == REG["ID"]
                or any(base <= addr < base + 4 * count for base, count, _ in TABLES.values()))

    def timing_dependent(self):
        return STATUS_REGISTERS

    def read(self, addr):
        addr &= 0xFFC
        if addr in self.masks:
            return self.value[addr]
        if addr == REG["ID"]:
            return C["LTM_ID_VALUE"]
        if addr == REG["IRQ_STATUS"]:
            return self.irq_status
        if addr == REG["ERR_STATUS"]:
            return self.err_status
        if addr == REG["STATUS"]:
            return 0
        return self.latched.get(addr, 0) & 0xFFFFFFFF

    def error(self, bit):
        self.err_status |= 1 << bit
        self.irq_status |= 2

    def latch(self, status, stats):
        self.frame_count += 1
        self.latched[REG["FRAME_COUNT"]] = self.frame_count
        self.latched[REG["FRAME_STATUS"]] = status
        self.latched[REG["STAT_LIMITED"]] = int(stats["limited"])
        self.latched[REG["STAT_CLAMPED"]] = int(stats["clamped"])
        self.latched[REG["STAT_FLAGGED"]] = int(stats["flagged"])
        for k in range(HIST_BINS):
            self.latched[REG["HIST_BASE"] + 4 * k] = int(stats["histogram"][k])
        self.irq_status |= 1

    def snapshot(self):
        """The frame context, in register units"""
        geometry = self.value[REG["GEOMETRY"]]
        top = self.value[REG["LUMA_TOP"]]
        bottom = self.value[REG["LUMA_BOTTOM"]]
        limit = self.value[REG["GAIN_LIMIT"]]
        cfg = {"width": geometry & 0x3FFF, "height": geometry >> 16 & 0x1FFF,
               "w00": top & 0x1FF, "w01": top >> 16 & 0x1FF,
               "w10": bottom & 0x1FF, "w11": bottom >> 16 & 0x1FF,
               "gain_min": signed(limit, 16), "gain_max": signed(limit >> 16, 16)}
        for key, (base, count, mask) in TABLES.items():
            values = [self.value[base + 4 * k] for k in range(count)]
            cfg[key] = [signed(v, 18) for v in values] if key == "tone" else values
        return cfg


def m_strobe(strobe):
    return sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)


def cfg_to_writes(cfg):
    """Register writes that program a context"""
    writes = [(REG["GEOMETRY"], cfg["height"] << 16 | cfg["width"]),
              (REG["LUMA_TOP"], cfg["w01"] << 16 | cfg["w00"]),
              (REG["LUMA_BOTTOM"], cfg["w11"] << 16 | cfg["w10"]),
              (REG["GAIN_LIMIT"], (cfg["gain_max"] & 0xFFFF) << 16 | (cfg["gain_min"] & 0xFFFF))]
    for key, (base, count, mask) in TABLES.items():
        writes.extend((base + 4 * k, value & mask) for k, value in enumerate(cfg[key]))
    return writes


# TABLES AND CURVES
def tone_line(slope, offset):
    """T(x) = slope x + offset, offset in stops, as 33 knots"""
    return [int(round(STOP * (slope * k / 2.0 + offset))) for k in range(TONE_N)]


def identity_detail():
    return [1024 * j for j in range(DETAIL_N)]


def detail_knee(knee_stops, slope):
    """F(x) = x up to the knee, then the given slope"""
    knots = []
    for j in range(DETAIL_N):
        x = j / 4.0
        y = x if x <= knee_stops else knee_stops + slope * (x - knee_stops)
        knots.append(int(round(STOP * y)))
    return knots


def default_cfg(width=64, height=64):
    return {"width": width, "height": height, "w00": 64, "w01": 64, "w10": 64, "w11": 64,
            "gain_min": -8 * STOP, "gain_max": 8 * STOP - 1,
            "tone": tone_line(0.5, 4.0), "detail0": detail_knee(1.0, 0.5),
            "detail1": detail_knee(1.0, 0.5), "detail2": identity_detail()}


def identity_cfg(width, height):
    cfg = default_cfg(width, height)
    cfg.update({"tone": tone_line(1.0, -4.0), "detail0": identity_detail(),
                "detail1": identity_detail(), "detail2": identity_detail()})
    return cfg


def identity_output(image):
    return np.minimum((np.asarray(image, dtype=np.int64) + 8) >> 4, 4095)


# BIT-EXACT AND FLOATING-POINT MODELS
def run_bit_exact(image, cfg, pad_start, flags, build):
    """One frame through the bit-exact model: output pixels and the frame's statistics"""
    params = {"PIXELS_PER_CLOCK": build["PIXELS_PER_CLOCK"], "pad_start": [int(v) for v in pad_start],
              "flags": [bool(v) for v in flags]}
    outputs, stats = stn_ltm_model.run([image], [model_cfg(cfg)], params)
    result = stats[0] if isinstance(stats, (list, tuple)) else stats
    return {"out": np.asarray(outputs[0], dtype=np.int64), "stats": result}


def float_output(module, image, cfg, pad_start):
    params = {"pad_start": [int(v) for v in pad_start]}
    outputs = module.run([image], [model_cfg(cfg)], params)
    out = outputs[0] if isinstance(outputs, (list, tuple)) else outputs
    return np.asarray(out, dtype=np.float64)


def model_cfg(cfg):
    return {key: value for key, value in cfg.items() if key != "missing_sof"}


# PORTS-LEVEL MODEL
class LtmPortModel(stn_ltm_model.LtmModel):
    """The bit-exact model's ports-level model, with its ingress, and a register file that keeps
    every frame's statistics for the reads at its close"""

    PIXEL_BITS = OUT_BITS

    def __init__(self, build=None):
        super().__init__(build)
        self.regs = LtmRegisters()
        self.closed = []                 # complete frames in the order their contexts close

    def reset_state(self):
        super().reset_state()
        self.closes_since_reset = 0

    def read(self, addr):
        addr &= 0xFFC
        if addr in self.regs.timing_dependent() and not self.quiet:
            raise ModelError("read of 0x%03X depends on timing: drain first" % addr)
        return self.regs.read(addr)

    # FRAME COMPLETION
    def compute(self, frame):
        image = frame.image.copy()
        for y in range(frame.height):
            image[y, frame.pad_start[y]:] = 0
        frame.result = run_bit_exact(image, frame.cfg, frame.pad_start, frame.flags, self.build)

    def pixel_word(self, frame, y, x):
        return int(frame.result["out"][y, x]) & 0xFFF

    def latch(self, frame):
        frame.status = frame.errors & C["LTM_FST_MASK"]
        self.regs.latch(frame.status, frame.result["stats"])
        self.frames.append(frame)
        self.closed.append(frame)
        self.closes_since_reset += 1
        frame.count_at_close = self.regs.frame_count


# SCENES
class LtmScenes(Scenes):
    def hdr_texture(self, height, width, low=40.0, high=60000.0, smooth=3):
        """Smooth texture over a wide linear range, spread evenly in stops"""
        field = self.texture(height, width, 2048, 1600, smooth).astype(np.float64) / 4095.0
        return np.clip(np.round(low * (high / low) ** field), 0, 65535).astype(np.int64)

    def ramp16(self, height, width):
        """Every 16-bit code in raster order, repeated to fill the frame"""
        codes = np.arange(height * width, dtype=np.int64) % 65536
        return codes.reshape(height, width)

    def fine_texture(self, height, width, depth=0.1, smallest=4, largest=16):
        """Texture of relative depth ±depth around 1, at scales of smallest to largest pixels"""
        total = np.zeros((height, width))
        for scale in (smallest, (smallest * largest) ** 0.5, largest):
            field = self.rng.standard_normal((height // 2 + 8, width // 2 + 8))
            field = np.kron(field, np.ones((2, 2)))[:height, :width]
            kernel = np.exp(-np.arange(-3 * int(scale), 3 * int(scale) + 1) ** 2 / (2.0 * (scale / 2) ** 2))
            kernel /= kernel.sum()
            field = np.apply_along_axis(lambda v: np.convolve(v, kernel, mode="same"), 0, field)
            field = np.apply_along_axis(lambda v: np.convolve(v, kernel, mode="same"), 1, field)
            total += field / (field.std() + 1e-12)
        total /= np.abs(total).max() + 1e-12
        return 1.0 + depth * total

    def step(self, height, width, edge, low, high):
        image = np.full((height, width), float(low))
        image[:, edge:] = high
        return np.clip(np.round(image), 0, 65535).astype(np.int64)


# SCENARIO BUILDER
class LtmScenario(PacedSink, Scenario):
    block = "ltm"

    def __init__(self, name):
        super().__init__(name)
        self.build = dict(DEFAULT_BUILD)
        self.plusargs = dict(DEFAULT_PLUSARGS)
        self.cfg = default_cfg()

    def scenes(self, name):
        return LtmScenes(self.rng(name))

    def inject_read(self, addr, occurrence):
        raise ValueError("the tone mapper has no memory port")

    inject_write = inject_read

    def write_lanes(self, addr, data, strobe):
        if not 0 <= strobe <= 0xF:
            raise ValueError("strobe %#x" % strobe)
        self.events.append(("W", addr, data & 0xFFFFFFFF, strobe))

    def reset(self, cycles=4, source_running=False):
        """source_running: the next beat is presented through the reset and taken after it"""
        self.events.append(("X", cycles, int(source_running)))

    # REGISTER PROGRAMS
    def program(self, width=None, height=None, **fields):
        """Write every register of the context, from the current one updated by fields"""
        cfg = dict(self.cfg)
        if width is not None:
            cfg["width"] = width
        if height is not None:
            cfg["height"] = height
        cfg.update(fields)
        for addr, data in cfg_to_writes(cfg):
            self.write(addr, data)
        self.cfg = cfg
        self.setup = {"width": cfg["width"], "height": cfg["height"]}

    def set(self, **fields):
        """Write only the registers whose value changes"""
        cfg = dict(self.cfg)
        cfg.update(fields)
        old = dict(cfg_to_writes(self.cfg))
        for addr, data in cfg_to_writes(cfg):
            if old.get(addr) != data:
                self.write(addr, data)
        self.cfg = cfg
        self.setup = {"width": cfg["width"], "height": cfg["height"]}

    def irq_enable(self, bits=3):
        self.write(REG["IRQ_ENABLE"], bits)

    def check_results(self, irq=True, histogram=True):
        """Status and statistics of the last completed frame; call after a drain"""
        self.check(REG["STATUS"])
        self.check(REG["FRAME_COUNT"])
        self.check(REG["FRAME_STATUS"])
        self.check(REG["ERR_STATUS"])
        if irq:
            self.check(REG["IRQ_STATUS"])
        self.check(REG["STAT_LIMITED"])
        self.check(REG["STAT_CLAMPED"])
        self.check(REG["STAT_FLAGGED"])
        if histogram:
            for k in range(HIST_BINS):
                self.check(REG["HIST_BASE"] + 4 * k)

    def clear_status(self):
        self.write(REG["ERR_STATUS"], ERR_MASK)
        self.write(REG["IRQ_STATUS"], 0x3)

    def statistics_at_closes(self, frames):
        """Read every statistic of each of the next frames when its frame-done interrupt rises,
        then clear the interrupt for the next one. Call after a drain, with IRQ_STATUS clear."""
        self.write(REG["IRQ_ENABLE"], 1)
        for index in range(frames):
            offset = 2
            for addr in STAT_REGISTERS:
                self.timed("irq_done", offset, index)
                self.events.append(("T", "irq_done", index, offset, "R", addr, ("close", index), 0xFFFFFFFF))
                offset += 2
            self.write_at("irq_done", offset, REG["IRQ_STATUS"], 1, count=index)

    # STREAM
    def frame(self, image, **options):
        image = np.asarray(image)
        if image.max(initial=0) > 0xFFFF or image.min(initial=0) < 0:
            raise ValueError("input pixels outside 16 bits")
        super().frame(image, **options)


# CASE FILES
def load_scenario(name):
    return gen_case.load_scenario(name, LtmScenario, (".py",))


def simulate(scenario, events):
    model = LtmPortModel(scenario.build)
    reads = []
    presenting = False
    for index, event in enumerate(events):
        kind = event[0]
        if kind == "P":
            check_held_write(events, index)
            model.write(event[2], event[3])
        elif kind == "W":
            if presenting and (event[1] & 0xFFC) not in (REG["IRQ_STATUS"], REG["IRQ_ENABLE"],
                                                          REG["ERR_STATUS"]):
                raise ModelError("write of 0x%03X races the beat presented through a reset" % event[1])
            model.write(event[1], event[2], event[3] if len(event) > 3 else 0xF)
        elif kind == "R":
            reads.append(model.read(event[1]) & event[2])
        elif kind == "T" and isinstance(event[6], tuple):
            reads.append(("close", len(model.closed) + event[6][1], event[5]))
        elif kind == "B":
            if len(event[1]) != model.ppc:
                raise ModelError("beat of %d pixels at %d pixels per clock" % (len(event[1]), model.ppc))
            model.beat(event[1], event[2], event[3])
        elif kind == "D":
            model.drain()
        elif kind == "X":
            model.reset()
            presenting = bool(event[2])
        elif kind == "E":
            model.end()
        if kind == "B":
            presenting = False
    model.close_reads = [resolve_close(model, read) for read in reads if isinstance(read, tuple)]
    return model, [read for read in reads if not isinstance(read, tuple)]


def resolve_close(model, read):
    _, index, addr = read
    if index >= len(model.closed):
        raise ModelError("a read at frame close %d, but only %d frames close" % (index, len(model.closed)))
    frame = model.closed[index]
    regs = LtmRegisters()
    regs.frame_count = frame.count_at_close - 1
    regs.latch(frame.status, frame.result["stats"])
    return regs.read(addr)


def uncertain_write(offset, beat):
    """A write completing in the cycle a frame's first beat is presented, or the next"""
    return offset <= 1 and beat[2]


def place_timed(events, choice):
    plain = [e for e in events if not (e[0] == "T" and isinstance(e[6], tuple))]
    return gen_case.place_timed(plain, choice, uncertain_write)


def timed_placeholders(events):
    """The timed reads at frame closes, put back between the placed events at their T lines"""
    return [e for e in events if e[0] == "T" and isinstance(e[6], tuple)]


def run_model(scenario):
    placed, ambiguous = place_timed(scenario.events, 0)
    closes = timed_placeholders(scenario.events)
    model, reads = simulate(scenario, with_closes(scenario.events, placed, closes))
    masks = [0xFFFFFFFF] * len(reads)
    expect = model.expect
    if ambiguous:
        other, other_reads = simulate(scenario, with_closes(scenario.events, place_timed(scenario.events, 1)[0],
                                                            closes))
        masks = [~(a ^ b) & 0xFFFFFFFF for a, b in zip(reads, other_reads)]
        expect = merge_expect(model.expect, other.expect)
        if model.close_reads != other.close_reads:
            raise ModelError("a read at a frame close depends on a timed write of uncertain effect")
    model.merged_expect = expect
    return model, stim_lines(scenario, reads, masks, model.close_reads)


def with_closes(events, placed, closes):
    """Placed events with the frame-close reads where their T lines stood, ahead of the next beat"""
    if not closes:
        return placed
    result = []
    beats_before = {}
    seen = 0
    for event in events:
        if event[0] == "B":
            seen += 1
        elif event[0] == "T" and isinstance(event[6], tuple):
            beats_before.setdefault(seen, []).append(event)
    seen = 0
    for event in placed:
        if event[0] == "B":
            result.extend(beats_before.pop(seen, []))
            seen += 1
        result.append(event)
    for rest in beats_before.values():
        result.extend(rest)
    return result


def stim_lines(scenario, reads, masks, close_reads):
    digits = hex_width(IN_BITS * scenario.build["PIXELS_PER_CLOCK"])
    lines = []
    read_index = 0
    close_index = 0
    for event in scenario.events:
        kind = event[0]
        if kind == "B":
            _, pixels, tuser, tlast, gap = event
            data = 0
            for index, pixel in enumerate(pixels):
                data |= (int(pixel) & 0xFFFF) << (IN_BITS * index)
            lines.append("B %0*x %d %d %d" % (digits, data, tuser, tlast, gap))
            continue
        if kind in ("S", "P"):
            line = paced_line(event)
        elif kind == "T" and isinstance(event[6], tuple):
            _, name, count, offset, access, addr, _, mask = event
            value = close_reads[close_index] & mask
            close_index += 1
            line = "T %s %d %d %s %03x %08x %08x" % (TIMED_EVENTS[name], count, offset, access, addr, value, mask)
        else:
            count = 1 if kind == "R" else 0
            body = gen_case.stim_lines([event], reads[read_index:read_index + count],
                                       masks[read_index:read_index + count], digits)
            read_index += count
            if not body:
                continue
            line = body[0]
        lines.append(with_slverr(line))
    return lines


def with_slverr(line):
    """W, R, T and P lines end with the pslverr of the access, 1 for an unmapped address. A W
    line then always carries its byte strobes."""
    words = line.split()
    if words[0] not in ("W", "R", "T", "P"):
        return line
    if words[0] == "W" and len(words) == 3:
        words.append("f")
    addr = words[{"T": 5, "P": 2}.get(words[0], 1)]
    words.append("0" if LtmRegisters.mapped(int(addr, 16)) else "1")
    return " ".join(words)


def write_case(scenario, model, stim, out, drain_marks=True):
    digits = hex_width(OUT_BITS * scenario.build["PIXELS_PER_CLOCK"])
    config = {"case": scenario.name, "block": "ltm", "build": scenario.build,
              "plusargs": scenario.plusargs}
    write_stimulus(scenario, model, stim, out, config, digits, drain_marks)
    save_frames(model, os.path.join(out, "model_frames.npz"))


def save_frames(model, path):
    """Inputs, outputs, padding and statistics of every frame, for the target measurements"""
    arrays = {}
    meta = []
    for index, frame in enumerate(model.frames):
        key = "f%d_" % index
        arrays[key + "input"] = frame.image.astype(np.int32)
        arrays[key + "output"] = np.asarray(frame.result["out"]).astype(np.int16)
        arrays[key + "flags"] = frame.flags
        arrays[key + "pad_start"] = frame.pad_start.astype(np.int32)
        stats = frame.result["stats"]
        cfg = {k: (list(map(int, v)) if isinstance(v, (list, tuple, np.ndarray)) else int(v))
               for k, v in frame.cfg.items()}
        base = [frame.height // 2, frame.width // 2]
        for _ in range(C["LTM_LEVELS"]):
            base = [(n + 1) // 2 for n in base]
        meta.append({"number": frame.number, "partial": frame.partial, "cfg": cfg,
                     "status": getattr(frame, "status", 0), "base_size": base,
                     "stats": {"histogram": [int(v) for v in stats["histogram"]],
                               "limited": int(stats["limited"]), "clamped": int(stats["clamped"]),
                               "flagged": int(stats["flagged"])}})
    arrays["meta"] = np.array(json.dumps(meta))
    np.savez_compressed(path, **arrays)


def main():
    parser = argparse.ArgumentParser(description="Generate a tone mapper test case folder")
    parser.add_argument("scenario")
    parser.add_argument("--out", required=True)
    parser.add_argument("--no-drain-marks", action="store_true",
                        help="leave the D lines out of expect.txt")
    args = parser.parse_args()
    scenario = load_scenario(args.scenario)
    model, stim = run_model(scenario)
    write_case(scenario, model, stim, args.out, drain_marks=not args.no_drain_marks)
    beats = sum(1 for item in model.expect if isinstance(item, tuple))
    print("%s: %d stimulus lines, %d expected beats, %d frames" % (
        scenario.name, len(stim), beats, len(model.frames)))


if __name__ == "__main__":
    main()
