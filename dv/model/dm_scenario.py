#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402
import stn_dm_model as dm  # noqa: E402
import stn_model as m  # noqa: E402
from gen_case import (PacedSink, check_held_write, hex_width, merge_expect, paced_line,  # noqa: E402
                      stim_lines, write_stimulus)
from scenario import Scenario, Scenes  # noqa: E402

DEFAULT_PLUSARGS = {"sink_stall_pct": 0, "src_seed": 1, "sink_seed": 3, "watchdog": 200000}


# REGISTER PROFILES

def chroma_noise_knots(read_noise=2.0, gain=0.25, scale=1.2):
    """Sigma of a color difference, a little above the raw sigma at the same level"""
    levels = 256.0 * np.arange(dm.CNOISE_N)
    sigma = scale * np.sqrt(read_noise ** 2 + gain * levels)
    return [int(v) for v in np.clip(np.round(16 * sigma), 0, 4095)]


def flat_chroma_noise(sigma_dn):
    return [int(min(4095, round(16 * sigma_dn)))] * dm.CNOISE_N


def chroma_range_knots(spread=2.0):
    u = np.arange(dm.CRANGE_N) / 4.0
    return [int(v) for v in np.round(255 * np.exp(-u * u / (2 * spread * spread)))]


CLASS_DISTANCE = [0.0, 2.0, 2.0 * 2 ** 0.5, 4.0, 2.0 * 5 ** 0.5, 4.0 * 2 ** 0.5]


def chroma_spatial_weights(spread=3.0):
    return [int(round(255 * np.exp(-d * d / (2 * spread * spread)))) for d in CLASS_DISTANCE]


def default_profile():
    return {"csw": chroma_spatial_weights(), "cnoise": chroma_noise_knots(),
            "crange": chroma_range_knots()}


# SCENES

class DmScenes(Scenes):
    def mosaic(self, rgb, phase):
        """Bayer frame of an (H, W, 3) image"""
        rgb = np.asarray(rgb)
        height, width, _ = rgb.shape
        red, blue = dm.site_masks(height, width, phase)
        out = rgb[:, :, 1].copy()
        out[red] = rgb[:, :, 0][red]
        out[blue] = rgb[:, :, 2][blue]
        return np.clip(np.round(out), 0, 4095).astype(np.int64)

    def color_texture(self, height, width, mean=(1800, 2048, 1600), amplitude=700,
                      chroma=300, smooth=2):
        """Correlated RGB texture: a shared luma field and two weaker chroma fields"""
        center = 2048
        luma = self.texture(height, width, center, amplitude, smooth) - center
        cr = self.texture(height, width, center, chroma, 2 * smooth) - center
        cb = self.texture(height, width, center, chroma, 2 * smooth) - center
        rgb = np.stack([mean[0] + luma + cr, mean[1] + luma, mean[2] + luma + cb], axis=2)
        return np.clip(rgb, 0, 4095).astype(np.float64)

    def slanted_edges(self, height, width, colors, angle=0.12, period=24, oversample=4):
        """Bands of the given RGB colors between parallel edges slanted by angle (radians)
        from vertical, area-sampled so the edges are sharp but not aliased"""
        offsets = (np.arange(oversample) + 0.5) / oversample
        y = (np.arange(height)[:, None, None, None] + offsets[None, None, :, None])
        x = (np.arange(width)[None, :, None, None] + offsets[None, None, None, :])
        position = x * np.cos(angle) + y * np.sin(angle)
        band = np.floor(position / period).astype(np.int64) % len(colors)
        palette = np.asarray(colors, dtype=np.float64)
        return palette[band].mean(axis=(2, 3))

    def zone_plate(self, height, width, mean=2048, amplitude=1500, top=0.3):
        """Gray rings whose frequency rises linearly to top cycles per pixel at the corner"""
        y = np.arange(height)[:, None] - (height - 1) / 2.0
        x = np.arange(width)[None, :] - (width - 1) / 2.0
        corner = np.hypot((height - 1) / 2.0, (width - 1) / 2.0)
        k = np.pi * top / corner
        gray = mean + amplitude * np.cos(k * (x * x + y * y))
        return np.repeat(gray[:, :, None], 3, axis=2)


# SCENARIO BUILDER

class DmScenario(PacedSink, Scenario):
    block = "dm"

    def __init__(self, name):
        super().__init__(name)
        self.build = dict(dm.DEFAULT_BUILD)
        self.plusargs = dict(DEFAULT_PLUSARGS)
        self.truth = {}

    def scenes(self, name):
        return DmScenes(self.rng(name))

    def inject_read(self, addr, occurrence):
        raise ValueError("the demosaic block has no memory port")

    inject_write = inject_read

    def write_lanes(self, addr, data, strobe):
        """APB write with pstrb = strobe"""
        if not 0 <= strobe <= 0xF:
            raise ValueError("strobe %#x" % strobe)
        self.events.append(("W", addr, data & 0xFFFFFFFF, strobe))

    def reset(self, cycles=4, source_running=False):
        """source_running: the next beat is presented through the reset and taken after it"""
        self.events.append(("X", cycles, int(source_running)))

    # REGISTER PROGRAMS
    def program(self, width, height, phase=0, chroma=True, threshold=64, profile=None):
        profile = profile or default_profile()
        self.write(dm.REG_GEOMETRY, (height << 16) | width)
        self.write(dm.REG_BAYER, phase)
        self.write(dm.REG_THRESHOLD, threshold)
        self.program_luts(profile)
        self.write(dm.REG_CTRL, dm.CTRL_CHROMA_EN if chroma else 0)
        self.setup = {"width": width, "height": height}

    def program_luts(self, profile):
        csw = profile["csw"]
        self.write(dm.REG_CHROMA_SW0, csw[0] | (csw[1] << 8) | (csw[2] << 16) | (csw[3] << 24))
        self.write(dm.REG_CHROMA_SW1, csw[4] | (csw[5] << 8))
        for index, value in enumerate(profile["cnoise"]):
            self.write(dm.REG_CNOISE_BASE + 4 * index, value)
        for index, value in enumerate(profile["crange"]):
            self.write(dm.REG_CRANGE_BASE + 4 * index, value)

    def geometry(self, width, height):
        self.write(dm.REG_GEOMETRY, (height << 16) | width)
        self.setup["width"], self.setup["height"] = width, height

    def check_results(self, irq=True):
        """Status and statistics of the last completed frame; call after a drain"""
        self.check(dm.REG_STATUS)
        self.check(dm.REG_FRAME_COUNT)
        self.check(dm.REG_FRAME_STATUS)
        self.check(dm.REG_ERR_STATUS)
        if irq:
            self.check(dm.REG_IRQ_STATUS)
        self.check(dm.REG_STAT_GREEN_H)
        self.check(dm.REG_STAT_GREEN_V)
        self.check(dm.REG_STAT_FLAGGED)

    def clear_status(self):
        self.write(dm.REG_ERR_STATUS, dm.ERR_MASK)
        self.write(dm.REG_IRQ_STATUS, 0x3)

    def add_truth(self, rgb):
        """Known RGB of the next frame to start, for the image targets"""
        started = sum(1 for event in self.events if event[0] == "B" and event[2])
        self.truth[started] = np.asarray(rgb, dtype=np.float64)

    def color_frames(self, count, height, width, phase=0, steps=((0, 2),), noise=20,
                     seed="scene", margin=16, **texture):
        """Mosaics of one color texture moved by steps[n] pixels from frame n - 1"""
        scenes = self.scenes(seed)
        rgb = scenes.color_texture(height + 2 * margin, width + 2 * margin, **texture)
        frames = []
        top, left = 0, 0
        for index in range(count):
            if index > 0:
                step = steps[(index - 1) % len(steps)]
                top, left = top + step[0], left + step[1]
            if abs(top) > margin or abs(left) > margin:
                raise ValueError("motion leaves the canvas")
            view = rgb[margin + top:margin + top + height, margin + left:margin + left + width]
            image = scenes.mosaic(view, phase)
            frames.append(scenes.noisy(image, noise) if noise else image)
        return frames

    def model_output(self):
        """RGB planes of the last frame sent so far, as the model computes it"""
        model = simulate(self, self.events)[0]
        return model.frames[-1].result.rgb.copy()


# CASE FILES

def load_scenario(name):
    return gen_case.load_scenario(name, DmScenario, (".py",))


# registers outside the snapshot, which a write may change while a frame start is pending
NO_SNAPSHOT = {dm.REG_IRQ_STATUS, dm.REG_IRQ_ENABLE, dm.REG_ERR_STATUS}


def simulate(scenario, events):
    model = dm.DmModel(scenario.build)
    reads = []
    presenting = False
    for index, event in enumerate(events):
        kind = event[0]
        if kind == "P":
            check_held_write(events, index)
            model.write(event[2], event[3])
        elif kind == "W":
            if presenting and (event[1] & 0xFFC) not in NO_SNAPSHOT:
                raise m.ModelError("write of 0x%03X races the beat presented through a reset" % event[1])
            model.write(event[1], event[2], event[3] if len(event) > 3 else 0xF)
        elif kind == "R":
            reads.append(model.read(event[1]) & event[2])
        elif kind == "B":
            if len(event[1]) != model.ppc:
                raise m.ModelError("beat of %d pixels at %d pixels per clock" % (len(event[1]), model.ppc))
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
    return model, reads


def uncertain_write(offset, beat):
    """A write completing 0 or 1 clocks after a frame's first beat is first presented"""
    return offset <= 1 and beat[2]


def place_timed(events, choice):
    return gen_case.place_timed(events, choice, uncertain_write)


def run_model(scenario):
    placed, ambiguous = place_timed(scenario.events, 0)
    model, reads = simulate(scenario, placed)
    masks = [0xFFFFFFFF] * len(reads)
    expect = model.expect
    if ambiguous:
        other, other_reads = simulate(scenario, place_timed(scenario.events, 1)[0])
        masks = [~(a ^ b) & 0xFFFFFFFF for a, b in zip(reads, other_reads)]
        expect = merge_expect(model.expect, other.expect)
    model.merged_expect = expect

    digits = hex_width(12 * scenario.build["PIXELS_PER_CLOCK"])
    return model, bench_lines(scenario.events, reads, masks, digits)


def bench_lines(events, reads, masks, digits):
    """stim.txt lines, with the sink pacing and held-beat writes of this testbench"""
    lines = []
    read_index = 0
    for event in events:
        kind = event[0]
        if kind in ("S", "P"):
            lines.append(paced_line(event))
        else:
            count = 1 if kind == "R" else 0
            lines.extend(stim_lines([event], reads[read_index:read_index + count],
                                    masks[read_index:read_index + count], digits))
            read_index += count
    return lines


def write_case(scenario, model, stim, out, drain_marks=True):
    digits = hex_width(36 * scenario.build["PIXELS_PER_CLOCK"])
    config = {"case": scenario.name, "block": "dm", "build": scenario.build,
              "plusargs": scenario.plusargs}
    write_stimulus(scenario, model, stim, out, config, digits, drain_marks)
    save_frames(model, os.path.join(out, "model_frames.npz"), scenario.truth)


def save_frames(model, path, truth):
    """Inputs, outputs and decisions of every frame, for the target measurements"""
    arrays = {}
    meta = []
    for index, frame in enumerate(model.frames):
        res = frame.result
        key = "f%d_" % index
        arrays[key + "input"] = frame.image.astype(np.int16)
        arrays[key + "output"] = res.rgb.astype(np.int16)
        arrays[key + "flags"] = res.flags
        arrays[key + "green_decision"] = res.green_decision.astype(np.int8)
        arrays[key + "diagonal"] = res.diagonal.astype(np.int8)
        arrays[key + "pairs"] = res.pairs.astype(np.int8)
        meta.append({"number": frame.number, "partial": frame.partial, "cfg": frame.cfg,
                     "status": getattr(frame, "status", 0)})
    for index, rgb in truth.items():
        arrays["f%d_truth" % index] = rgb.astype(np.float32)
    arrays["meta"] = np.array(json.dumps(meta))
    np.savez_compressed(path, **arrays)


def main():
    parser = argparse.ArgumentParser(description="Generate a demosaic test case folder")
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
