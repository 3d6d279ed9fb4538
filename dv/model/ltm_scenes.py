#!/usr/bin/env python3
import argparse
import os
import sys
import zlib

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_ltm_float as lf  # noqa: E402
import stn_ltm_model as lm  # noqa: E402

CONTRAST_MARGIN = 64             # interior pixels keep this far from the region boundary
HALO_REACH = 64                  # overshoot is looked for this far beside the step
PLATEAU_SPAN = 64                # plateau columns, just beyond the reach
TEXTURE_DEPTH = 0.1
TEXTURE_SCALES = (4, 8, 16)
REGION_STOPS = 10
STEP_STOPS = 8


def rng(name):
    return np.random.default_rng(zlib.crc32(name.encode()))


def to_pixels(values):
    return np.clip(np.round(values), 0, lm.IN_MAX).astype(np.int64)


# SCENES

def ramp16():
    """Every 16-bit code once, 256 x 256"""
    return np.arange(1 << 16, dtype=np.int64).reshape(256, 256)


def hdr_texture(height, width, seed="hdr texture", low=2.0, high=15.9):
    """Smooth log-luminance field from `low` to `high` stops, fine texture and a Bayer pattern"""
    source = rng(seed)
    field = ndimage.gaussian_filter(source.standard_normal((height, width)), width / 16.0,
                                    mode="wrap")
    field = (field - field.min()) / (field.max() - field.min())
    fine = ndimage.gaussian_filter(source.standard_normal((height, width)), 1.5)
    fine /= np.abs(fine).max()
    colour = np.tile(np.array([[0.9, 1.0], [1.0, 0.6]]), (height // 2, width // 2))
    level = np.exp2(low + (high - low) * field) * (1.0 + 0.3 * fine) * colour
    return to_pixels(level)


def block_texture(height, width, source, scales=TEXTURE_SCALES):
    """Mean of random +-1 block fields, one per block size: values in [-1, 1]"""
    total = np.zeros((height, width))
    for size in scales:
        rows = -(-height // size) + 1
        cols = -(-width // size) + 1
        signs = source.choice([-1.0, 1.0], (rows, cols))
        top, left = source.integers(0, size, 2)
        y = (np.arange(height) + top) // size
        x = (np.arange(width) + left) // size
        total += signs[y][:, x]
    return total / len(scales)


def two_regions(height=256, width=768, dark_stops=5.5, seed="two regions"):
    """Dark left and bright right half 10 stops apart, each with +-10% texture at 4 to 16 px"""
    boundary = width // 2
    level = np.full((height, width), 2.0 ** dark_stops)
    level[:, boundary:] *= 2.0 ** REGION_STOPS
    texture = block_texture(height, width, rng(seed))
    return to_pixels(level * (1.0 + TEXTURE_DEPTH * texture)), boundary


def step(height=128, width=512, dark_stops=6.0):
    """Vertical 8-stop step in the middle of a flat frame"""
    edge = width // 2
    image = np.full((height, width), 2.0 ** dark_stops)
    image[:, edge:] *= 2.0 ** STEP_STOPS
    return to_pixels(image), edge


def throughput_frames(count=3, height=128, width=3840):
    return [hdr_texture(height, width, seed="throughput %d" % index) for index in range(count)]


# CONTEXTS

def compressive_tone():
    """Concave T from 3 to 11.9 stops over the input's 16"""
    x = 0.5 * np.arange(lm.TONE_N)
    curve = 3.0 + 8.9 * np.log2(1.0 + x / 4.0) / np.log2(5.0)
    return [int(round(lm.STOP * v)) for v in curve]


def accuracy_cfg(width, height):
    cfg = lm.default_cfg(width, height)
    cfg.update({"tone": compressive_tone(), "detail0": lm.detail_knee(0.5, 0.5, 1.25),
                "detail1": lm.detail_knee(1.0, 0.5, 1.1), "detail2": lm.detail_knee(1.0, 0.75)})
    return cfg


def slope_half_cfg(width, height, offset=3.5, detail=None):
    cfg = lm.default_cfg(width, height)
    detail = detail or lm.identity_detail()
    cfg.update({"tone": lm.tone_line(0.5, offset), "detail0": list(detail),
                "detail1": list(detail), "detail2": list(detail)})
    return cfg


def halo_detail():
    """F(x) = x up to one stop, slope 1/4 above"""
    return lm.detail_knee(1.0, 0.25)


# MEASUREMENTS

def identity_misses(image, out):
    expected = np.minimum((np.asarray(image) + 8) >> 4, lm.OUT_MAX)
    wrong = np.asarray(out) != expected
    return int(wrong.sum()), int(np.abs(np.asarray(out) - expected).max())


def accuracy_error(bits, exact):
    error = np.abs(np.asarray(bits, dtype=np.float64) - exact)
    return float(error.mean()), float(error.max())


def interior(mask, margin=CONTRAST_MARGIN):
    """Pixels of the mask at least `margin` pixels (Chebyshev) from any pixel outside it"""
    outside = ~mask
    grown = ndimage.maximum_filter(outside.astype(np.uint8), size=2 * margin + 1,
                                   mode="constant", cval=0)
    return mask & (grown == 0)


def contrast(values):
    return float(values.std() / values.mean())


def local_contrast(image, out, boundary):
    """Per region (dark, bright): input and output contrast; and the ratio of output means"""
    image = np.asarray(image, dtype=np.float64)
    out = np.asarray(out, dtype=np.float64)
    bright = np.zeros(image.shape, dtype=bool)
    bright[:, boundary:] = True
    regions = {}
    for name, mask in (("dark", ~bright), ("bright", bright)):
        inside = interior(mask)
        regions[name] = {"in": contrast(image[inside]), "out": contrast(out[inside]),
                         "mean": float(out[inside].mean()), "pixels": int(inside.sum())}
        regions[name]["change"] = regions[name]["out"] / regions[name]["in"] - 1.0
    ratio = regions["bright"]["mean"] / regions["dark"]["mean"]
    return regions, ratio


def overshoot(out, edge):
    """Peak deviation of the mean column profile from its plateau within HALO_REACH of the edge,
    in DN and as a share of the plateau, dark side first"""
    profile = np.asarray(out, dtype=np.float64).mean(axis=0)
    sides = []
    for near, far in ((profile[edge - HALO_REACH:edge],
                       profile[edge - HALO_REACH - PLATEAU_SPAN:edge - HALO_REACH]),
                      (profile[edge:edge + HALO_REACH],
                       profile[edge + HALO_REACH:edge + HALO_REACH + PLATEAU_SPAN])):
        plateau = float(far.mean())
        peak = float(np.abs(near - plateau).max())
        sides.append({"plateau": plateau, "dn": peak, "share": peak / plateau})
    return sides


# TARGETS ON THE MODELS

def identity_target():
    lines = []
    passed = True
    scenes = (("textured HDR 512 x 256", hdr_texture(256, 512)), ("16-bit ramp 256 x 256", ramp16()))
    for name, image in scenes:
        height, width = image.shape
        outputs, stats = lm.run([image], [lm.identity_cfg(width, height)])
        misses, worst = identity_misses(image, outputs[0])
        passed &= misses == 0
        lines.append("%s: %d of %d pixels differ from min((p + 8) >> 4, 4095), max %d DN, "
                     "%d clamped" % (name, misses, image.size, worst, stats[0]["clamped"]))
    return "identity", lines, passed


def accuracy_scene():
    image = hdr_texture(256, 512, seed="accuracy")
    return image, accuracy_cfg(512, 256)


def accuracy_target():
    image, cfg = accuracy_scene()
    bits = lm.process_frame(image, cfg).out
    exact = lf.process_frame(image, cfg)["out"]
    mae, worst = accuracy_error(bits, exact)
    high = exact > 2048
    mae_high, worst_high = accuracy_error(bits[high], exact[high])
    lines = ["MAE %.3f DN (limit 0.5), max %.3f DN (limit 2) over %d pixels" % (mae, worst, image.size),
             "above 2048 DN: MAE %.3f DN, max %.3f DN over %d pixels" % (mae_high, worst_high,
                                                                         int(high.sum()))]
    return "accuracy", lines, mae <= 0.5 and worst <= 2.0


def contrast_target():
    image, boundary = two_regions()
    height, width = image.shape
    cfg = slope_half_cfg(width, height)
    lines = []
    passed = True
    for name, out in (("bit-exact", lm.process_frame(image, cfg).out),
                      ("float", lf.process_frame(image, cfg)["out"])):
        regions, ratio = local_contrast(image, out, boundary)
        error = ratio / 2.0 ** (REGION_STOPS / 2) - 1.0
        text = []
        for region in ("dark", "bright"):
            r = regions[region]
            text.append("%s %.4f in, %.4f out (%+.1f%%), mean %.1f DN" % (
                region, r["in"], r["out"], 100 * r["change"], r["mean"]))
            if name == "bit-exact":
                passed &= abs(r["change"]) <= 0.15
        if name == "bit-exact":
            passed &= abs(error) <= 0.10
        lines.append("%s: %s; ratio %.2f (%+.1f%% of 32)" % (name, "; ".join(text), ratio,
                                                           100 * error))
    return "local contrast", lines, passed


def halo_target():
    image, edge = step()
    height, width = image.shape
    shots = {}
    for name, detail in (("compressing", halo_detail()), ("identity", lm.identity_detail())):
        cfg = slope_half_cfg(width, height, offset=2.0, detail=detail)
        shots[name] = overshoot(lm.process_frame(image, cfg).out, edge)
    worst = {name: max(side["dn"] for side in sides) for name, sides in shots.items()}
    ratio = worst["compressing"] / worst["identity"] if worst["identity"] else float("inf")
    lines = []
    for name, sides in shots.items():
        lines.append("%s remaps: dark side %.2f DN (%.1f%% of %.1f), bright side %.2f DN "
                     "(%.1f%% of %.1f)" % (name, sides[0]["dn"], 100 * sides[0]["share"],
                                           sides[0]["plateau"], sides[1]["dn"],
                                           100 * sides[1]["share"], sides[1]["plateau"]))
    side_ratios = [shots["compressing"][k]["dn"] / shots["identity"][k]["dn"] for k in (0, 1)]
    lines.append("peak deviation %.2f against %.2f DN, ratio %.3f (limit 0.5); per side %.3f dark, "
                 "%.3f bright" % (worst["compressing"], worst["identity"], ratio, side_ratios[0],
                                  side_ratios[1]))
    return "halo", lines, ratio <= 0.5 and worst["identity"] > 0


def throughput_scene():
    frames = throughput_frames()
    height, width = frames[0].shape
    cfgs = [accuracy_cfg(width, height)] * len(frames)
    outputs, stats = lm.run(frames, cfgs, {"pad_start": [None] * len(frames),
                                           "flags": [None] * len(frames)})
    lines = ["%d frames of %d x %d, output %d to %d DN, %d clamped" % (
        len(frames), width, height, min(int(o.min()) for o in outputs),
        max(int(o.max()) for o in outputs), sum(s["clamped"] for s in stats))]
    return "throughput scene", lines, True


TARGETS = {"identity": identity_target, "accuracy": accuracy_target,
           "local_contrast": contrast_target, "halo": halo_target,
           "throughput": throughput_scene}


def main():
    parser = argparse.ArgumentParser(description="Tone mapper targets measured on the models")
    parser.add_argument("targets", nargs="*", help="default: all of %s" % ", ".join(TARGETS))
    args = parser.parse_args()
    failed = 0
    for name in args.targets or list(TARGETS):
        title, lines, passed = TARGETS[name]()
        print("%s %s" % (title, "PASS" if passed else "FAIL"))
        for line in lines:
            print("  " + line)
        failed += not passed
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
