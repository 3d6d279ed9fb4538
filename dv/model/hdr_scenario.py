#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402
import stn_hdr_model as hm  # noqa: E402
from gen_case import hex_width, merge_expect, stim_lines  # noqa: E402
from scenario import Scenario, Scenes  # noqa: E402
from stn_model import ModelError  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HG = "hg"
LG = "lg"
STREAMS = (HG, LG)
OTHER = {HG: LG, LG: HG}

DEFAULT_BUILD = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096}
MAX_HEIGHT = 4096
DEFAULT_PLUSARGS = {"sink_stall_pct": 0, "src_seed": 1, "sink_seed": 3, "watchdog": 200000}


# CONSTANTS
def read_consts(names=("stn_consts.vh", "stn_hdr_consts.vh")):
    """Integer localparams of the include files, in the order they are declared"""
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    literal = re.compile(r"\d*'([hdb])([0-9a-fA-F_]+)")
    bases = {"h": 16, "d": 10, "b": 2}
    for name in names:
        with open(os.path.join(ROOT, "rtl", "include", name)) as handle:
            for line in handle:
                match = pattern.match(line.split("//")[0])
                if not match:
                    continue
                text = literal.sub(lambda m: str(int(m.group(2).replace("_", ""), bases[m.group(1)])),
                                   match.group(2))
                try:
                    values[match.group(1)] = int(eval(text, {"__builtins__": {}}, dict(values)))
                except Exception:  # noqa: BLE001
                    continue
    return values


C = read_consts()
REG = {name[len("HDR_REG_"):]: value for name, value in C.items() if name.startswith("HDR_REG_")}
ERR = {name: C["HDR_ERR_" + name] for name in ("SHORT_LINE", "LONG_LINE", "MISSING_SOF", "EARLY_SOF",
                                               "PAIR_MISSED", "SILENT", "CONFIG", "RATIO")}
ERR_SHIFT = {HG: C["HDR_ERR_HG_LSB"], LG: C["HDR_ERR_LG_LSB"]}
FST_MASK = C["HDR_FST_STREAM_MASK"]
ING_LAT = C["HDR_ING_LAT"]
LINE_LAT = C["HDR_LINE_LAT"]
HALF = C["HDR_HALF"]
WEIGHT_ONE = 1 << C["HDR_WEIGHT_FRAC"]
LEAD_ROWS = 2                   # rows a stream may run ahead of the other before it is held
HOLD_SLACK = 24                 # how far a modelled hold may be off, clocks
MIN_WIDTH = 16
MIN_HEIGHT = 8
TABLE_KEYS = ("sat_lut", "noise_lut", "motion_lut")
TABLE_BASE = {"sat_lut": REG["SAT_BASE"], "noise_lut": REG["NOISE_BASE"], "motion_lut": REG["MOTION_BASE"]}
TABLE_SIZE = {"sat_lut": C["HDR_SAT_N"], "noise_lut": C["HDR_NOISE_N"], "motion_lut": C["HDR_MOTION_N"]}
W1C_REGISTERS = (REG["IRQ_STATUS"], REG["ERR_STATUS"])
STATUS_REGISTERS = (REG["IRQ_STATUS"], REG["ERR_STATUS"], REG["STATUS"], REG["FRAME_COUNT"],
                    REG["FRAME_STATUS"], REG["STAT_LOW_WM"], REG["STAT_SAT"], REG["STAT_FLAGGED"])


def err_bit(stream, name):
    return 1 << (ERR_SHIFT[stream] + ERR[name])


# REGISTERS
class HdrRegisters:
    """Register file as the interface specification gives it"""

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {REG["CTRL"]: 0, REG["GEOMETRY"]: 0, REG["BLACK_HG"]: 0, REG["BLACK_LG"]: 0,
                       REG["RATIO"]: C["HDR_R_RESET"], REG["CLIP"]: C["HDR_CLIP_RESET"],
                       REG["PAIR_WINDOW"]: C["HDR_PAIR_WINDOW_RESET"], REG["IRQ_ENABLE"]: 0}
        for key in TABLE_KEYS:
            for k in range(TABLE_SIZE[key]):
                self.values[TABLE_BASE[key] + 4 * k] = 0
        self.irq_status = 0
        self.err_status = 0
        self.frame_count = 0
        self.frame_status = 0
        self.low_wm = 0
        self.sat = 0
        self.flagged = 0

    @staticmethod
    def mapped(addr):
        addr &= 0xFFC
        table = any(TABLE_BASE[key] <= addr < TABLE_BASE[key] + 4 * TABLE_SIZE[key] for key in TABLE_KEYS)
        return table or addr in STATUS_REGISTERS or addr in (
            REG["ID"], REG["CTRL"], REG["GEOMETRY"], REG["BLACK_HG"], REG["BLACK_LG"], REG["RATIO"],
            REG["CLIP"], REG["PAIR_WINDOW"], REG["IRQ_ENABLE"])

    @staticmethod
    def mask(addr):
        if addr == REG["CTRL"]:
            return 0x7
        if addr == REG["GEOMETRY"]:
            return 0x1FFF3FFF
        if addr in (REG["BLACK_HG"], REG["BLACK_LG"], REG["CLIP"]):
            return 0xFFF
        if addr == REG["RATIO"]:
            return 0x1FFFFF
        if addr == REG["PAIR_WINDOW"]:
            return 0xFFFFF
        if addr == REG["IRQ_ENABLE"]:
            return 0x3
        if REG["NOISE_BASE"] <= addr < REG["NOISE_BASE"] + 4 * TABLE_SIZE["noise_lut"]:
            return 0xFFF
        return 0x7FF

    def write(self, addr, data, strobe=0xF):
        addr &= 0xFFC
        lanes = 0
        for b in range(4):
            if strobe >> b & 1:
                lanes |= 0xFF << (8 * b)
        if addr == REG["IRQ_STATUS"]:
            self.irq_status &= ~(data & lanes)
        elif addr == REG["ERR_STATUS"]:
            self.err_status &= ~(data & lanes)
        elif addr in self.values:
            value = ((self.values[addr] & ~lanes) | (data & lanes)) & self.mask(addr)
            table = (REG["SAT_BASE"] <= addr < REG["SAT_BASE"] + 4 * TABLE_SIZE["sat_lut"]
                     or REG["MOTION_BASE"] <= addr < REG["MOTION_BASE"] + 4 * TABLE_SIZE["motion_lut"])
            if table:
                value = min(value, WEIGHT_ONE)
            self.values[addr] = value

    def read(self, addr, status=0):
        addr &= 0xFFC
        if addr == REG["ID"]:
            return C["HDR_ID_VALUE"]
        fixed = {REG["IRQ_STATUS"]: self.irq_status, REG["ERR_STATUS"]: self.err_status,
                 REG["STATUS"]: status, REG["FRAME_COUNT"]: self.frame_count,
                 REG["FRAME_STATUS"]: self.frame_status, REG["STAT_LOW_WM"]: self.low_wm,
                 REG["STAT_SAT"]: self.sat, REG["STAT_FLAGGED"]: self.flagged}
        if addr in fixed:
            return fixed[addr] & 0xFFFFFFFF
        return self.values.get(addr, 0)

    def error(self, bits):
        if bits:
            self.err_status |= bits
            self.irq_status |= 2

    def snapshot(self):
        """The frame context, keyed as the model's default_cfg()"""
        cfg = hm.default_cfg()
        geometry = self.values[REG["GEOMETRY"]]
        ctrl = self.values[REG["CTRL"]]
        fields = {"width": geometry & 0x3FFF, "height": geometry >> 16 & 0x1FFF, "mode": ctrl & 3,
                  "motion_en": ctrl >> 2 & 1, "black_hg": self.values[REG["BLACK_HG"]],
                  "black_lg": self.values[REG["BLACK_LG"]], "ratio": self.values[REG["RATIO"]],
                  "clip": self.values[REG["CLIP"]]}
        for key in TABLE_KEYS:
            fields[key] = [self.values[TABLE_BASE[key] + 4 * k] for k in range(TABLE_SIZE[key])]
        for key, value in fields.items():
            if key not in cfg:
                raise ModelError("the model's context has no field %s" % key)
            cfg[key] = value
        return cfg

    @property
    def window(self):
        return self.values[REG["PAIR_WINDOW"]]


def geometry_legal(cfg, build):
    width, height = cfg["width"], cfg["height"]
    return (MIN_WIDTH <= width <= build["MAX_WIDTH"] and width % 4 == 0
            and MIN_HEIGHT <= height <= MAX_HEIGHT and height % 2 == 0)


def ratio_legal(cfg):
    return C["HDR_R_MIN"] <= cfg["ratio"] <= C["HDR_R_MAX"]


# PAIRS AND STREAM FRAMES
class StreamFrame:
    def __init__(self, cfg, missing=False):
        self.width = cfg["width"]
        self.height = cfg["height"]
        self.image = np.zeros((self.height, self.width), dtype=np.int64)
        self.flags = np.zeros(self.height, dtype=bool)
        self.row = 0
        self.col = 0
        self.errors = 0                 # FRAME_STATUS bits of the stream, unshifted
        self.row_ends = []              # acceptance edge of each row's last beat
        self.last_beat = None
        self.padded_from = None         # first edge of the padding of an absent stream
        if missing:
            self.flags[:] = True

    @property
    def complete(self):
        return self.row >= self.height

    def end(self):
        """Pad the open row and every remaining row, flagged"""
        if not self.complete:
            self.flags[self.row:] = True
            self.row = self.height
            self.col = 0


class Pair:
    def __init__(self, number, cfg, opener, request, legal):
        self.number = number
        self.cfg = cfg
        self.opener = opener
        self.request = request
        self.legal = legal
        self.grant_min = request + (3 if legal else 2)   # edge of n = 0, earliest and latest
        self.grant_max = self.grant_min
        self.side = {opener: "joined", OTHER[opener]: "waiting"}
        self.frames = {HG: None, LG: None}
        self.drop_bits = 0
        self.partial = False
        self.result = None
        self.status = 0
        self.close = None               # nominal close edge of the context
        self.close_min = None
        self.close_max = None

    def complete(self):
        return all(self.frames[s] is not None and self.frames[s].complete for s in STREAMS)


class Ingress:
    def __init__(self):
        self.mode = "idle"              # idle, frame, discard (to tlast), drop (to tuser)
        self.frame = None
        self.pair = None
        self.owes_pad = False           # padded frame of a pair it missed, after its open frame


INFINITE = 10 ** 12


# PORTS-LEVEL MODEL
class HdrPortModel:
    """Takes the phases of a scenario in order and decides, from the nominal arrival time of
    every beat, which frames pair, which stream is absent, which late partner is dropped and
    which rows are padded. Every decision must hold for any timing the block may take: an
    unknown grant, a stalled output or a hold by a full ring widens the range of a time, and a
    decision inside a range fails."""

    def __init__(self, build, margin=0, stalls=False):
        self.build = dict(build)
        self.ppc = self.build["PIXELS_PER_CLOCK"]
        self.margin = margin
        self.stalls = stalls
        self.expect = []
        self.pairs_done = []
        self.timed = []
        self.uncertain = []
        self.choice = 0
        self.clock = 0                  # last edge taken, on one time axis for every phase
        self.clears = []                # timed W1C writes of ERR_STATUS in the running phase
        self.raises = []                # (bits, earliest, latest) edges of error raises meanwhile
        self.reset_state()

    def reset_state(self):
        self.regs = HdrRegisters()
        self.ingress = {s: Ingress() for s in STREAMS}
        self.pairs = []                 # legal pairs with output still to emit, in grant order
        self.granted = []               # legal pairs in grant order, for the context estimate
        self.dropped = []               # illegal pairs still taking a partner
        self.row_done = {HG: [], LG: []}    # edge at which each ring row is complete, from reset
        self.slack = {HG: 0, LG: 0}         # how much later than modelled a stream may run
        self.pulse_due = {HG: -1, LG: -1}   # latest edge of a frame end pulse a stream owes
        self.number = 0
        self.quiet = True

    # EVENTS
    def write(self, addr, data, strobe=0xF):
        self.regs.write(addr, data, strobe)

    def read(self, addr):
        addr &= 0xFFC
        if addr in STATUS_REGISTERS and not self.quiet:
            raise ModelError("read of 0x%03X depends on timing: drain first" % addr)
        return self.regs.read(addr)

    def reset(self):
        for pair in self.pairs:
            self.emit_partial(pair)
        self.expect.append("X")
        self.reset_state()

    def drain(self):
        self.settle(INFINITE)
        for stream in STREAMS:
            if self.ingress[stream].frame is not None:
                raise ModelError("drain while the %s ingress is inside a frame" % stream.upper())
        if self.pairs:
            raise ModelError("drain with pair %d incomplete" % self.pairs[0].number)
        self.expect.append("D")
        self.quiet = True
        self.slack = {HG: 0, LG: 0}

    # ERROR RAISES
    def raise_error(self, bits, earliest, latest=INFINITE):
        """Set ERR_STATUS bits at an edge known within a range, for the timed W1C writes"""
        self.regs.error(bits)
        if self.clears and bits:
            self.raises.append((bits, earliest, latest))

    def resolve_clears(self):
        """A timed W1C write clears a bit unless an event sets it at the write's edge or later"""
        for clear in sorted(self.clears, key=lambda c: c["edge"]):
            edge = clear["edge"]
            for pair in self.pairs + self.dropped:
                if "waiting" in pair.side.values() and self.expiry(pair)[0] <= edge:
                    raise ModelError("W1C of ERR_STATUS at edge %d near the window end of pair %d"
                                     % (edge, pair.number))
            for bit in range(16):
                mask = 1 << bit
                if not clear["data"] & mask or not self.regs.err_status & mask:
                    continue
                raises = [(low, high) for bits, low, high in self.raises if bits & mask]
                if any(low >= edge for low, high in raises):
                    continue
                if any(high >= edge for low, high in raises):
                    raise ModelError("W1C of ERR_STATUS bit %d at edge %d meets a raise between edges "
                                     "%s" % (bit, edge, ", ".join("%d to %d" % r for r in raises)))
                self.regs.err_status &= ~mask
        self.clears = []
        self.raises = []

    # PAIR WINDOWS
    def expiry(self, pair):
        """First edges at which a partner can no longer join, earliest and latest"""
        window = self.regs.window
        return pair.grant_min + window + 1, pair.grant_max + window + 1

    def settle(self, edge):
        """Streams still waiting for windows that have surely ended by `edge` are absent"""
        for pair in self.pairs + self.dropped:
            for stream in STREAMS:
                late = self.expiry(pair)[1] + self.margin + self.slack[pair.opener]
                if pair.side[stream] == "waiting" and edge >= late:
                    self.absent(pair, stream)
        self.dropped = [p for p in self.dropped if "waiting" in p.side.values()]
        self.emit_ready()

    def absent(self, pair, stream):
        pair.side[stream] = "absent"
        expiry = self.expiry(pair)
        latest = expiry[1] + self.margin + self.slack[pair.opener] + 1
        self.raise_error(err_bit(stream, "PAIR_MISSED"), expiry[0] - 1, latest)
        if not pair.legal:
            return
        self.pulse_due[stream] = INFINITE
        frame = StreamFrame(pair.cfg)
        frame.end()
        frame.errors |= 1 << ERR["PAIR_MISSED"]
        frame.padded_from = self.expiry(pair)[1]
        pair.frames[stream] = frame
        ingress = self.ingress[stream]
        if ingress.mode in ("frame", "discard") and ingress.frame is not None:
            ingress.owes_pad = frame
        else:
            ingress.mode = "drop"
            self.pulse_due[stream] = latest + 1
            self.pad_rows(stream, frame, frame.padded_from)

    # INGRESS
    def beat(self, stream, edge, pixels, tuser, tlast):
        self.quiet = False
        self.settle(edge)
        ingress = self.ingress[stream]
        if ingress.mode == "drop":
            if not tuser:
                return
            ingress.mode = "idle"
        if ingress.mode == "discard":
            if tuser:
                ingress.mode = "frame" if ingress.frame is not None else "idle"
            else:
                if tlast:
                    ingress.mode = "frame" if ingress.frame is not None else "idle"
                return
        if ingress.mode == "frame" and tuser:
            self.line_error(stream, "EARLY_SOF", edge)
            self.end_frame(stream, edge)
            self.frame_done(stream)
        if ingress.mode == "idle":
            if not self.request(stream, edge, missing=not tuser):
                return
        self.take(stream, edge, pixels, tlast)

    def take(self, stream, edge, pixels, tlast):
        ingress = self.ingress[stream]
        frame = ingress.frame
        count = len(pixels)
        frame.image[frame.row, frame.col:frame.col + count] = pixels
        frame.col += count
        frame.last_beat = edge
        if tlast and frame.col < frame.width:
            self.line_error(stream, "SHORT_LINE", edge)
            frame.flags[frame.row] = True
            self.next_row(stream, edge)
        elif frame.col == frame.width:
            if not tlast:
                self.line_error(stream, "LONG_LINE", edge)
                frame.flags[frame.row] = True
                self.next_row(stream, edge)
                if ingress.mode != "drop":
                    ingress.mode = "discard"
            else:
                self.next_row(stream, edge)

    def end_frame(self, stream, edge):
        """End the open frame, its open and remaining rows padded from `edge`"""
        frame = self.ingress[stream].frame
        beats = frame.width // self.ppc
        rows = frame.height - frame.row
        self.row_done[stream].extend(edge + (k + 1) * beats for k in range(rows))
        frame.end()

    def line_error(self, stream, name, edge):
        frame = self.ingress[stream].frame
        frame.errors |= 1 << ERR[name]
        self.raise_error(err_bit(stream, name), edge + 1)

    def next_row(self, stream, edge):
        frame = self.ingress[stream].frame
        frame.row_ends.append(edge)
        self.row_done[stream].append(edge)
        frame.row += 1
        frame.col = 0
        if frame.complete:
            self.frame_done(stream)

    def frame_done(self, stream):
        ingress = self.ingress[stream]
        ingress.frame = None
        ingress.pair = None
        ingress.mode = "idle"
        if ingress.owes_pad:
            frame = ingress.owes_pad
            ingress.owes_pad = False
            ingress.mode = "drop"
            start = self.row_done[stream][-1] if self.row_done[stream] else frame.padded_from
            self.pulse_due[stream] = max(start, frame.padded_from) + ING_LAT + 2
            self.pad_rows(stream, frame, max(start, frame.padded_from))
        self.emit_ready()

    def pad_rows(self, stream, frame, start):
        """Rows an ingress makes up are written one per W/P clocks from `start`"""
        beats = frame.width // self.ppc
        self.row_done[stream].extend(start + (k + 1) * beats for k in range(frame.height))

    # PAIRING
    def request(self, stream, edge, missing):
        """Frame start accepted at `edge`. Returns whether its beats are taken."""
        request = edge + (2 if missing else 1)
        for pair in self.pairs + self.dropped:
            if pair.opener == stream and pair.side[OTHER[stream]] == "waiting":
                request = max(request, self.expiry(pair)[1] + self.margin)
        self.settle(request)
        ingress = self.ingress[stream]
        other = OTHER[stream]
        window = self.regs.window

        # join
        for pair in self.pairs + self.dropped:
            if pair.side[stream] != "waiting":
                continue
            if request + self.slack[stream] > pair.grant_min + window - self.margin:
                raise ModelError("%s request at edge %d too close to the window end of pair %d "
                                 "(edges %d to %d)" % (stream.upper(), request, pair.number,
                                                       pair.grant_min + window, pair.grant_max + window))
            pair.side[stream] = "joined"
            if not pair.legal:
                self.drop_frame(stream, pair, request)
                return False
            self.start_frame(stream, pair, missing, edge)
            return True

        # late partner
        newest = self.granted[-1] if self.granted else None
        if newest is not None and newest.side[stream] == "absent":
            ends = newest.frames[other].row_ends
            half = newest.cfg["height"] // 2
            early = sum(1 for end in ends
                        if end + ING_LAT + self.slack[other] < request - 1 - self.margin)
            late = sum(1 for end in ends if end + ING_LAT < request + 1 + self.margin + self.slack[stream])
            if newest.frames[other].complete and len(ends) < half:
                early = late = newest.cfg["height"]
            if (early < half) != (late < half):
                raise ModelError("%s late start at edge %d too close to row H/2 of pair %d"
                                 % (stream.upper(), request, newest.number))
            if late < half:
                ingress.mode = "drop"
                # PAIR_MISSED shows in the cycle of the skip answer, the cycle after the request,
                # so it is written at the edge that ends the request's cycle. An owed frame end
                # pulse delays the answer by an amount the model does not know.
                latest = request + self.slack[stream] + self.margin
                if self.pulse_due[stream] >= request - 1:
                    latest = INFINITE
                self.raise_error(err_bit(stream, "PAIR_MISSED"), request, latest)
                return False

        # open
        cfg = self.snapshot(edge)
        legal = geometry_legal(cfg, self.build) and ratio_legal(cfg)
        pair = Pair(self.number, cfg, stream, request, legal)
        self.number += 1
        if not legal:
            if not geometry_legal(cfg, self.build):
                pair.drop_bits |= 1 << ERR["CONFIG"]
            if not ratio_legal(cfg):
                pair.drop_bits |= 1 << ERR["RATIO"]
            self.dropped.append(pair)
            self.drop_frame(stream, pair, request)
            return False
        if len(self.granted) >= 2:
            older = self.granted[-2]
            if older.close_min is None or older.close_min + 1 > pair.grant_min:
                pair.grant_max = INFINITE if older.close_max is None else max(
                    pair.grant_max, older.close_max + 1)
        self.pairs.append(pair)
        self.granted.append(pair)
        self.start_frame(stream, pair, missing, edge)
        return True

    def snapshot(self, edge):
        """Writes that complete before the opening beat is presented are in the snapshot,
        and those completing in that cycle or the next are taken as the alternative says"""
        regs = self.regs
        near = [w for w in self.timed if not w["applied"] and w["edge"] <= edge + 1]
        if near:
            if any(w["edge"] < edge for w in near):
                raise ModelError("internal: a timed write was not applied in time")
            self.uncertain.extend(near)
            if self.choice:
                saved = dict(regs.values)
                for write in near:
                    regs.write(write["addr"], write["data"])
                cfg = regs.snapshot()
                regs.values = saved
                return cfg
        return regs.snapshot()

    def drop_frame(self, stream, pair, request):
        self.ingress[stream].mode = "drop"
        self.raise_error(pair.drop_bits << ERR_SHIFT[stream], request + 1)

    def start_frame(self, stream, pair, missing, edge):
        ingress = self.ingress[stream]
        frame = StreamFrame(pair.cfg, missing)
        if missing:
            frame.errors |= 1 << ERR["MISSING_SOF"]
            self.raise_error(err_bit(stream, "MISSING_SOF"), edge + 1)
        pair.frames[stream] = frame
        ingress.frame = frame
        ingress.pair = pair
        ingress.mode = "frame"

    # HELD STREAMS
    def hold(self, stream, edge):
        """Edge from which the next beat of a stream can be taken: a stream whose next ring row
        is more than LEAD_ROWS past the rows the other stream has completed waits for them.
        None while the other stream has yet to produce those rows."""
        ingress = self.ingress[stream]
        if ingress.mode != "frame" or ingress.frame is None:
            return edge
        row = len(self.row_done[stream])
        need = row - LEAD_ROWS
        done = self.row_done[OTHER[stream]]
        if need <= 0:
            return edge
        if len(done) < need:
            return None
        return max(edge, done[need - 1] + 1)

    # SILENT STREAM
    def silence_due(self, stream, held):
        """Edge at which the frame of a stream that has stopped is ended, given the edge from
        which the other stream is held by its full ring, or None if it cannot be"""
        ingress = self.ingress[stream]
        frame = ingress.frame
        pair = ingress.pair
        if frame is None or pair is None or pair.side[OTHER[stream]] != "joined" or frame.complete:
            return None
        last = frame.last_beat if frame.last_beat is not None else pair.request
        return max(last + ING_LAT + 1, held) + self.regs.window

    def end_silent(self, stream, edge):
        frame = self.ingress[stream].frame
        frame.errors |= 1 << ERR["SILENT"]
        self.raise_error(err_bit(stream, "SILENT"), (frame.last_beat or 0) + 1)
        self.end_frame(stream, edge)
        self.frame_done(stream)
        self.ingress[stream].mode = "drop"

    # OUTPUT
    def emit_ready(self):
        while self.pairs and self.pairs[0].complete():
            pair = self.pairs.pop(0)
            self.emit(pair, pair.cfg["height"])
            self.estimate_close(pair)
            self.close(pair)

    def estimate_close(self, pair):
        """Close edge of a pair's context in unstalled flow, earliest and latest"""
        beats = pair.cfg["width"] // self.ppc
        height = pair.cfg["height"]
        ends = []
        for stream in STREAMS:
            frame = pair.frames[stream]
            if frame.row_ends and len(frame.row_ends) == height:
                ends.append(frame.row_ends[-1])
            elif frame.padded_from is not None:
                ends.append(frame.padded_from + height * beats)
            else:
                ends.append((frame.row_ends or [pair.request])[-1] + height * beats)
        close = max(ends) + 4 * beats + LINE_LAT
        index = self.granted.index(pair)
        if index > 0 and self.granted[index - 1].close is not None:
            close = max(close, self.granted[index - 1].close + height * beats)
        pair.close = close
        pair.close_min = close - 2 * beats - 16
        pair.close_max = INFINITE if self.stalls else close + 2 * beats + 16

    def compute(self, pair):
        frames = pair.frames
        result = hm.merge_frame(pair.cfg, frames[HG].image, frames[LG].image,
                                frames[HG].flags.copy(), frames[LG].flags.copy())
        pair.result = result
        return result

    def emit(self, pair, rows):
        result = self.compute(pair)
        out = np.asarray(result["out"], dtype=np.int64)
        width = pair.cfg["width"]
        for y in range(rows):
            for x in range(0, width, self.ppc):
                data = 0
                for i in range(self.ppc):
                    data |= int(out[y, x + i]) << (16 * i)
                self.expect.append((data, int(y == 0 and x == 0), int(x + self.ppc == width)))
        self.pairs_done.append(pair)

    def emit_partial(self, pair):
        """Pair cut by a reset: rows whose window has arrived in both streams can leave"""
        for stream in STREAMS:
            if pair.frames[stream] is None:
                pair.frames[stream] = StreamFrame(pair.cfg)
        height = pair.cfg["height"]
        rows = min(pair.frames[s].row for s in STREAMS)
        ready = sum(1 for y in range(height) if min(y + HALF, height - 1) < rows)
        pair.partial = True
        self.emit(pair, ready)

    def close(self, pair):
        stats = pair.result["stats"]
        regs = self.regs
        status = 0
        for stream in STREAMS:
            status |= (pair.frames[stream].errors & FST_MASK) << ERR_SHIFT[stream]
        pair.status = status
        regs.frame_status = status
        regs.frame_count += 1
        regs.low_wm = int(stats["low_wm"])
        regs.sat = int(stats["sat"])
        regs.flagged = int(stats["flagged_hg"]) | int(stats["flagged_lg"]) << C["HDR_FLAGGED_LG_LSB"]
        regs.irq_status |= 1


# SCENES
class HdrScenes(Scenes):
    def scene(self, height, width, low=100, high=30000, smooth=2):
        """Smooth texture over a wide linear range in electrons, so both knees are crossed"""
        field = self.texture(height, width, 2048, 1600, smooth).astype(np.float64) / 4095.0
        return low * (high / low) ** field


# SCENARIO BUILDER
class HdrScenario(Scenario):
    block = "hdr"

    def __init__(self, name, seed=1):
        super().__init__(name)
        self.seed = seed
        self.build = dict(DEFAULT_BUILD)
        self.plusargs = dict(DEFAULT_PLUSARGS)
        self.lanes = {HG: [], LG: []}
        self.syncs = 0
        self.cfg = hm.Sensor(4.0).cfg()
        self.window = C["HDR_PAIR_WINDOW_RESET"]
        self.truth = {}
        self.margin = 0
        self.running = False
        self.phase_beats = {HG: 0, LG: 0}

    def rng(self, name):
        # Seed 1 keeps the draws every case had before runs took a seed
        if self.seed == 1:
            return super().rng(name)
        return super().rng("%s/seed%d" % (name, self.seed))

    def scenes(self, name):
        return HdrScenes(self.rng(name))

    def inject_read(self, addr, occurrence):
        raise ValueError("the HDR block has no memory port")

    inject_write = inject_read

    # PHASES
    # Control lines and beats run at the same time between two sync points. A control line that
    # must not race a beat (a write, a reset, a drain-free read of a status register) is put
    # behind a sync point, and so is the first beat after such a line.
    def sync(self):
        self.syncs += 1
        self.events.append(("Z", self.syncs))
        for stream in STREAMS:
            self.lanes[stream].append(("Z", self.syncs))
        self.phase_beats = {HG: 0, LG: 0}

    def control_since_sync(self):
        tail = []
        for event in reversed(self.events):
            if event[0] == "Z":
                break
            tail.append(event)
        return tail

    def beats_since_sync(self):
        return any(self.phase_beats.values())

    def before_control(self):
        if self.beats_since_sync():
            self.sync()

    def before_beats(self):
        if self.running:
            if any(e[0] == "W" for e in self.control_since_sync()):
                raise ValueError("a write between a reset and the beats presented through it")
            self.running = False
            return
        if self.syncs == 0 or any(e[0] not in ("G", "T") for e in self.control_since_sync()):
            self.sync()

    def write(self, addr, data):
        self.before_control()
        self.events.append(("W", addr, data & 0xFFFFFFFF))

    def write_lanes(self, addr, data, strobe):
        self.before_control()
        self.events.append(("W", addr, data & 0xFFFFFFFF, strobe))

    def check(self, addr, mask=0xFFFFFFFF):
        self.before_control()
        self.events.append(("R", addr, mask))

    def idle(self, cycles, stream=None):
        if stream is None:
            self.before_control()
            self.events.append(("I", cycles))
        else:
            if not self.beats_since_sync():
                self.before_beats()
            self.lanes[stream].append(("I", cycles))

    def drain(self):
        self.events.append(("D",))
        self.sync()

    def reset(self, cycles=4, running=False):
        """running: both sources present their next beats through the reset, so the next
        beats go in without a sync point and no write may come before them"""
        self.sync()
        self.events.append(("X", cycles))
        self.running = running

    def end(self):
        self.sync()
        for stream in STREAMS:
            self.lanes[stream].append(("E",))
        self.events.append(("E",))

    def write_at(self, event, offset, addr, data, count=0):
        """Timed write. On "present" and "accept", count is the HG beat of the current or next
        phase, from zero at its start. The line goes ahead of the phase's sync point, so it is
        armed before the first beat is presented."""
        self.timed(event, offset, count)
        line = ("T", event, count, offset, "W", addr, data & 0xFFFFFFFF, 0xFFFFFFFF)
        self.place_timed(event, count, line)

    def read_at(self, event, offset, addr, expected, mask=0xFFFFFFFF, count=0):
        self.timed(event, offset, count)
        line = ("T", event, count, offset, "R", addr, expected & mask, mask)
        self.place_timed(event, count, line)

    def place_timed(self, event, count, line):
        if event not in ("present", "accept"):
            self.events.append(line)
            return
        if self.beats_since_sync():
            count += self.phase_beats[HG]
            line = line[:2] + (count,) + line[3:]
            index = max(i for i, e in enumerate(self.events) if e[0] == "Z")
            self.events.insert(index, line)
        else:
            self.before_beats()
            index = max(i for i, e in enumerate(self.events) if e[0] == "Z")
            self.events.insert(index, line)

    def beat_on(self, stream, pixels, tuser=0, tlast=0, gap=0):
        if not any(self.phase_beats.values()):
            self.before_beats()
        self.lanes[stream].append(("B", tuple(int(p) for p in pixels), int(tuser), int(tlast), int(gap)))
        self.phase_beats[stream] += 1

    def beat(self, pixels, tuser=0, tlast=0, gap=0):
        raise ValueError("name the stream: beat_on(HG or LG, ...)")

    # REGISTER PROGRAMS
    def program(self, width=None, height=None, **fields):
        """Write every register of the context, from the model's defaults updated by fields"""
        cfg = hm.default_cfg()
        cfg.update(self.cfg)
        if width is not None:
            cfg["width"] = width
        if height is not None:
            cfg["height"] = height
        cfg.update(fields)
        for addr, data in hm.cfg_to_writes(cfg):
            self.write(addr, data)
        self.cfg = cfg
        self.setup = {"width": cfg["width"], "height": cfg["height"]}

    def set(self, **fields):
        """Write only the registers whose value changes"""
        cfg = dict(self.cfg)
        cfg.update(fields)
        old = dict(hm.cfg_to_writes(self.cfg))
        for addr, data in hm.cfg_to_writes(cfg):
            if old.get(addr) != data:
                self.write(addr, data)
        self.cfg = cfg
        self.setup = {"width": cfg["width"], "height": cfg["height"]}

    def pair_window(self, clocks):
        self.write(REG["PAIR_WINDOW"], clocks)
        self.window = clocks

    def irq_enable(self, bits=3):
        self.write(REG["IRQ_ENABLE"], bits)

    def check_results(self, irq=True):
        """Status and statistics of the last completed pair; call after a drain"""
        self.check(REG["STATUS"])
        self.check(REG["FRAME_COUNT"])
        self.check(REG["FRAME_STATUS"])
        self.check(REG["ERR_STATUS"])
        if irq:
            self.check(REG["IRQ_STATUS"])
        self.check(REG["STAT_LOW_WM"])
        self.check(REG["STAT_SAT"])
        self.check(REG["STAT_FLAGGED"])

    def clear_status(self):
        self.write(REG["ERR_STATUS"], 0xFFFF)
        self.write(REG["IRQ_STATUS"], 0x3)

    # STREAMS
    def row_beats(self, width=None):
        return (width or self.cfg["width"]) // self.build["PIXELS_PER_CLOCK"]

    def rows(self, count, row_gap=0, width=None):
        """Clocks taken by count rows at full rate with row_gap idle clocks after each"""
        return count * (self.row_beats(width) + row_gap)

    def frame_on(self, stream, image, gap=0, row_gap=0, rng=None, tuser=True, short=None,
                 long=None, stop=None, first_row=0):
        """One frame of beats on one stream, with the options of the stn_top builder. stop:
        (row, beats) sends that many beats of the row and ends the frame's beats there."""
        ppc = self.build["PIXELS_PER_CLOCK"]
        image = np.asarray(image)
        height, width = image.shape
        count = width // ppc
        short = short or {}
        long = long or {}
        for y in range(first_row, height):
            sent = count
            if stop is not None and y == stop[0]:
                sent = stop[1]
            elif y in short:
                sent = short[y]
            for index in range(sent):
                last = index == sent - 1
                tlast = last and (y not in long) and (stop is None or y != stop[0])
                idle = self.gap_value(gap, rng) + (row_gap if last else 0)
                self.beat_on(stream, image[y, index * ppc:(index + 1) * ppc],
                             tuser=tuser and y == first_row and index == 0, tlast=tlast, gap=idle)
            if y in long:
                extra, ends = long[y]
                for index in range(extra):
                    self.beat_on(stream, [0xABC] * ppc, tlast=ends and index == extra - 1,
                                 gap=self.gap_value(gap, rng))
            if stop is not None and y == stop[0]:
                return

    def pair(self, hg, lg, skew=0, hg_options=None, lg_options=None, **options):
        """Both frames of a pair. skew > 0 starts LG that many clocks after HG, skew < 0 starts
        HG -skew clocks after LG. Other options go to both streams."""
        if not self.beats_since_sync():
            self.before_beats()
        for stream, image, extra in ((HG, hg, hg_options), (LG, lg, lg_options)):
            delay = skew if stream == LG else -skew
            if delay > 0:
                self.idle(delay, stream)
            kwargs = dict(options)
            kwargs.update(extra or {})
            if image is not None:
                self.frame_on(stream, image, **kwargs)

    def frames(self, pairs, skew=0, **options):
        """Pairs back to back on both streams, each stream gap-free unless options say"""
        if not self.beats_since_sync():
            self.before_beats()
        for stream in STREAMS:
            delay = skew if stream == LG else -skew
            if delay > 0:
                self.idle(delay, stream)
            for hg, lg in pairs:
                self.frame_on(stream, hg if stream == HG else lg, **options)

    def captures(self, count, height, width, ratio=None, seed="scene", steps=((0, 0),), noise=True,
                 margin=8, low=100, high=30000, moves=((0, 0),)):
        """HG and LG frames of one scene moved by steps[n] pixels from frame n - 1, taken by the
        model's sensor at the programmed black levels. LG of frame n sees the scene moved by
        moves[n] more, so the two captures of a pair disagree where it has texture."""
        ratio = ratio or self.cfg["ratio"] / float(1 << C["HDR_R_FRAC"])
        sensor = hm.Sensor(ratio, black_hg=self.cfg["black_hg"], black_lg=self.cfg["black_lg"])
        scenes = self.scenes(seed)
        canvas = scenes.scene(height + 2 * margin, width + 2 * margin, low, high)
        frames = []
        top, left = 0, 0
        for index in range(count):
            if index > 0:
                step = steps[(index - 1) % len(steps)]
                top, left = top + step[0], left + step[1]
            view = canvas[margin + top:margin + top + height, margin + left:margin + left + width]
            hg, lg = sensor.capture(view, scenes.rng, noise=bool(noise))
            move = moves[index % len(moves)]
            if max(abs(top), abs(left), abs(top + move[0]), abs(left + move[1])) > margin:
                raise ValueError("motion leaves the canvas")
            if move != (0, 0):
                y, x = margin + top + move[0], margin + left + move[1]
                lg = sensor.capture(canvas[y:y + height, x:x + width], scenes.rng, noise=bool(noise))[1]
            frames.append((hg, lg))
        return frames

    def add_truth(self, scene):
        """Known linear scene of the next pair to open, for the image targets"""
        started = sum(1 for event in self.lanes[HG] if event[0] == "B" and event[2])
        self.truth[started] = np.asarray(scene, dtype=np.float64)


# CASE FILES
def load_scenario(name, seed=1):
    return gen_case.load_scenario(name, lambda case: HdrScenario(case, seed), (".py",))


def split_phases(events, lanes):
    """Control events and both lanes cut at their sync points"""
    def cut(items):
        phases = [[]]
        marks = []
        for item in items:
            if item[0] == "Z":
                marks.append(item[1])
                phases.append([])
            else:
                phases[-1].append(item)
        return phases, marks

    control, marks = cut(events)
    result = {"control": control}
    for stream in STREAMS:
        phases, lane_marks = cut(lanes[stream])
        if lane_marks != marks:
            raise ModelError("the %s script and stim.txt have different sync points" % stream.upper())
        result[stream] = phases
    return result


def lane_times(lane, holds, start):
    """Nominal acceptance edge of every beat of one phase's lane, the sources never held"""
    edge = start
    times = []
    beat = 0
    for event in lane:
        if event[0] == "I":
            edge += event[1]
        elif event[0] == "B":
            edge += holds.get(beat, 0)
            times.append(edge)
            edge += 1 + event[4]
            beat += 1
    return times


def simulate(scenario, choice=0):
    stalls = int(scenario.plusargs.get("sink_stall_pct", 0)) > 0
    model = HdrPortModel(scenario.build, scenario.margin, stalls)
    model.choice = choice
    reads = []
    phases = split_phases(scenario.events, scenario.lanes)
    armed = []
    for index, control in enumerate(phases["control"]):
        lanes = {s: phases[s][index] for s in STREAMS}
        run_phase(model, control, lanes, reads, armed)
        armed = [e for e in control if e[0] == "T" and e[1] in ("present", "accept")]
    return model, reads


def run_phase(model, control, lanes, reads, armed):
    """One phase: the control lines ahead of the beats, the beats of both streams in time
    order, then the drain and what follows it. Timed writes on HG beats were armed in the
    phase before. A phase starts at the earliest edge it can, one after the last beat of the
    phase before, and no decision may depend on how much later it really starts."""
    beats = any(e[0] == "B" for s in STREAMS for e in lanes[s])
    start = model.clock + 1
    position = 0
    if beats or any(e[0] == "W" for e in control):
        for pair in model.pairs + model.dropped:
            if "waiting" in pair.side.values():
                raise ModelError("pair %d still waits for its partner at a sync point" % pair.number)
    while position < len(control) and control[position][0] not in ("D", "E"):
        event = control[position]
        kind = event[0]
        if kind == "X":
            model.reset()
            start = model.clock + 1 + event[1] + 3
        elif beats and kind in ("W", "I"):
            raise ModelError("%s line while the sources run: time it on a beat" % kind)
        elif kind == "W":
            model.write(event[1], event[2], event[3] if len(event) > 3 else 0xF)
        elif kind == "R":
            if beats and (event[1] & 0xFFC) in STATUS_REGISTERS:
                raise ModelError("read of 0x%03X while the sources run" % event[1])
            reads.append(model.read(event[1]) & event[2])
        position += 1

    if beats:
        stream_phase(model, lanes, start, armed)
    elif armed and any(e[0] == "T" for e in armed):
        raise ModelError("a write timed on an HG beat in a phase without beats")

    for event in control[position:]:
        kind = event[0]
        if kind == "D":
            model.drain()
        elif kind == "W":
            model.write(event[1], event[2], event[3] if len(event) > 3 else 0xF)
        elif kind == "R":
            reads.append(model.read(event[1]) & event[2])
        elif kind == "X":
            model.reset()
        elif kind == "E":
            model.settle(INFINITE)


def stream_phase(model, lanes, start, armed):
    holds = {}
    timed = []
    clears = []
    for event in armed:
        _, name, count, offset, kind, addr, data, _ = event
        if name == "present" and offset < 1:
            holds[count] = max(holds.get(count, 0), 1 - offset)
        if kind == "W" and (addr & 0xFFC) not in W1C_REGISTERS:
            timed.append((name, count, offset, addr, data))
        elif kind == "W" and (addr & 0xFFC) == REG["ERR_STATUS"]:
            clears.append((count, offset, data))

    times = {s: lane_times(lanes[s], holds if s == HG else {}, start) for s in STREAMS}
    model.timed = []
    for name, count, offset, addr, data in timed:
        if count >= len(times[HG]):
            raise ModelError("timed write on HG beat %d of a phase with %d" % (count, len(times[HG])))
        model.timed.append({"edge": times[HG][count] + offset, "beat": count, "addr": addr,
                            "data": data, "applied": False})
    for count, offset, data in clears:
        if count >= len(times[HG]):
            raise ModelError("timed write on HG beat %d of a phase with %d" % (count, len(times[HG])))
        model.clears.append({"edge": times[HG][count] + offset, "data": data})

    # Beats in edge order, HG ahead of LG in a shared cycle and writes after both. A held
    # stream is delayed from that beat on, with the writes timed on its later beats.
    # Beats are taken at the edge the scripts give them, HG ahead of LG in a shared cycle and
    # writes after both. A stream that may be held by its full ring keeps its edges, and the
    # longest hold it may have seen is kept as its slack, which every later decision allows for.
    beats = {s: [e for e in lanes[s] if e[0] == "B"] for s in STREAMS}
    position = {HG: 0, LG: 0}
    while True:
        candidates = []
        for order, stream in enumerate(STREAMS):
            index = position[stream]
            if index < len(beats[stream]):
                candidates.append((times[stream][index], order, stream))
        writes = [w for w in model.timed if not w["applied"]]
        if not candidates and not writes:
            break
        if candidates:
            edge, _, stream = min(candidates)
            if writes:
                write = min(writes, key=lambda w: w["edge"])
                if write["edge"] < edge:
                    model.regs.write(write["addr"], write["data"])
                    write["applied"] = True
                    continue
        else:
            for write in writes:
                model.regs.write(write["addr"], write["data"])
                write["applied"] = True
            continue
        model.settle(edge)
        if not held(model, stream, edge, times, position, beats):
            continue
        _, pixels, tuser, tlast, _ = beats[stream][position[stream]]
        model.beat(stream, edge, pixels, tuser, tlast)
        model.clock = max(model.clock, edge)
        position[stream] += 1
    model.settle(max(c["edge"] for c in model.clears) if model.clears else 0)
    model.resolve_clears()
    model.timed = []


def held(model, stream, edge, times, position, beats):
    """Account for a hold of the next beat of a stream. Returns False when the model state
    changed first (a window ended or the other stream's frame was ended for silence)."""
    free = model.hold(stream, edge)
    other = OTHER[stream]
    index = position[other]
    following = times[other][index] if index < len(beats[other]) else None
    if free is not None:
        if free > edge:
            model.slack[stream] = max(model.slack[stream], free - edge + HOLD_SLACK)
        return True

    # The other stream has not made the rows yet: it may have stopped, it may be waiting to
    # join or be padded, or it is simply behind.
    end = model.silence_due(other, edge)
    if end is not None:
        slack = model.margin + 2 * HOLD_SLACK + model.slack[HG] + model.slack[LG]
        if following is None or following > end + slack:
            model.end_silent(other, end)
            return False
        if following > end - slack:
            raise ModelError("%s beat at edge %d too close to the silence end at %d"
                             % (other.upper(), following, end))
    waiting = [model.expiry(p)[1] + model.margin + model.slack[p.opener]
               for p in model.pairs + model.dropped if "waiting" in p.side.values()]
    if waiting and (following is None or min(waiting) < following):
        model.settle(min(waiting))
        return False
    if following is None:
        model.slack[stream] = INFINITE
    else:
        rows = model.ingress[stream].frame.width // model.ppc * LEAD_ROWS if model.ingress[stream].frame else 0
        model.slack[stream] = max(model.slack[stream], following - edge + rows + HOLD_SLACK)
    return True


def run_model(scenario):
    model, reads = simulate(scenario, 0)
    masks = [0xFFFFFFFF] * len(reads)
    expect = model.expect
    if model.uncertain:
        if len({id(w) for w in model.uncertain}) > 1:
            raise ModelError("more than one timed write of uncertain effect")
        other, other_reads = simulate(scenario, 1)
        masks = [~(a ^ b) & 0xFFFFFFFF for a, b in zip(reads, other_reads)]
        expect = merge_expect(model.expect, other.expect)
    model.merged_expect = expect
    return model, control_lines(scenario, reads, masks), lane_lines(scenario)


def control_lines(scenario, reads, masks):
    digits = hex_width(12 * scenario.build["PIXELS_PER_CLOCK"])
    lines = []
    chunk = []
    read_index = 0

    def flush():
        nonlocal read_index
        count = sum(1 for e in chunk if e[0] == "R")
        body = stim_lines(chunk, reads[read_index:read_index + count],
                          masks[read_index:read_index + count], digits)
        lines.extend(with_slverr(line) for line in body)
        read_index += count
        chunk.clear()

    for event in scenario.events:
        if event[0] == "Z":
            flush()
            lines.append("Z %d" % event[1])
        else:
            chunk.append(event)
    flush()
    return lines


def with_slverr(line):
    """W, R and T lines end with the pslverr of the access, 1 for an unmapped address. A W line
    then always carries its byte strobes."""
    words = line.split()
    if words[0] not in ("W", "R", "T"):
        return line
    if words[0] == "W" and len(words) == 3:
        words.append("f")
    addr = words[5] if words[0] == "T" else words[1]
    words.append("0" if HdrRegisters.mapped(int(addr, 16)) else "1")
    return " ".join(words)


def lane_lines(scenario):
    digits = hex_width(12 * scenario.build["PIXELS_PER_CLOCK"])
    result = {}
    for stream in STREAMS:
        lines = []
        for event in scenario.lanes[stream]:
            if event[0] == "B":
                _, pixels, tuser, tlast, gap = event
                data = 0
                for index, pixel in enumerate(pixels):
                    data |= (pixel & 0xFFF) << (12 * index)
                lines.append("B %0*x %d %d %d" % (digits, data, tuser, tlast, gap))
            elif event[0] == "I":
                lines.append("I %d" % event[1])
            elif event[0] == "Z":
                lines.append("Z %d" % event[1])
            elif event[0] == "E":
                lines.append("E")
        result[stream] = lines
    return result


def write_case(scenario, model, stim, lanes, out, drain_marks=True):
    digits = hex_width(16 * scenario.build["PIXELS_PER_CLOCK"])
    config = {"case": scenario.name, "block": "hdr", "build": scenario.build,
              "plusargs": scenario.plusargs}
    gen_case.write_stimulus(scenario, model, stim, out, config, digits, drain_marks)
    for stream in STREAMS:
        with open(os.path.join(out, "%s_stim.txt" % stream), "w") as handle:
            handle.write("\n".join(lanes[stream]) + "\n")
    save_frames(model, os.path.join(out, "model_frames.npz"), scenario.truth)


def save_frames(model, path, truth):
    """Inputs, outputs, weights and decisions of every pair, for the target measurements"""
    arrays = {}
    meta = []
    for index, pair in enumerate(model.pairs_done):
        result = pair.result
        key = "f%d_" % index
        for stream in STREAMS:
            arrays[key + stream] = pair.frames[stream].image.astype(np.int16)
            arrays[key + stream + "_flags"] = pair.frames[stream].flags
        arrays[key + "output"] = np.asarray(result["out"]).astype(np.int32)
        arrays[key + "wm"] = np.asarray(result["wm"]).astype(np.int16)
        arrays[key + "wsat"] = np.asarray(result["wsat"]).astype(np.int16)
        cfg = {k: (list(map(int, v)) if isinstance(v, (list, tuple, np.ndarray)) else int(v))
               for k, v in pair.cfg.items()}
        meta.append({"number": pair.number, "partial": pair.partial, "cfg": cfg,
                     "status": pair.status, "sides": pair.side,
                     "stats": {k: int(v) for k, v in result["stats"].items()}})
    for index, scene in truth.items():
        arrays["f%d_truth" % index] = scene.astype(np.float32)
    arrays["meta"] = np.array(json.dumps(meta))
    np.savez_compressed(path, **arrays)


def main():
    parser = argparse.ArgumentParser(description="Generate an HDR test case folder")
    parser.add_argument("scenario")
    parser.add_argument("--out", required=True)
    parser.add_argument("--no-drain-marks", action="store_true",
                        help="leave the D lines out of expect.txt")
    parser.add_argument("--seed", type=int, default=1, help="seed of the case's draws")
    args = parser.parse_args()
    scenario = load_scenario(args.scenario, args.seed)
    model, stim, lanes = run_model(scenario)
    write_case(scenario, model, stim, lanes, args.out, drain_marks=not args.no_drain_marks)
    beats = sum(1 for item in model.expect if isinstance(item, tuple))
    print("%s: %d control lines, %d HG and %d LG lines, %d expected beats, %d pairs" % (
        scenario.name, len(stim), len(lanes[HG]), len(lanes[LG]), beats, len(model.pairs_done)))


if __name__ == "__main__":
    main()
