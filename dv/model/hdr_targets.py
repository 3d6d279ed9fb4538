#!/usr/bin/env python3
import os
import sys

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_hdr_float as hf  # noqa: E402
import stn_hdr_model as hm  # noqa: E402
import targets  # noqa: E402

WINDOW_ROWS_AHEAD = 3            # output row r waits for input row min(r + 3, H - 1)
LINE_DELAY_ROWS = 3              # unstalled: 3 W/P + HDR_LINE_LAT after input row r ends
LINE_LAT = 38


class HdrCaseData(targets.CaseData):
    def beat_pixels(self, data):
        return [(data >> (16 * i)) & 0xFFFF for i in range(self.ppc)]

    def pairs(self):
        """Meta of every pair that left a whole output frame"""
        return [(index, meta) for index, meta in enumerate(self.meta) if not meta["partial"]]

    def output_frames(self):
        """Output frames as received, checked against the geometry of every complete pair"""
        images = super().output_frames()
        pairs = self.pairs()
        if len(images) != len(pairs):
            raise ValueError("%d output frames, %d expected" % (len(images), len(pairs)))
        for image, (_, meta) in zip(images, pairs):
            shape = (meta["cfg"]["height"], meta["cfg"]["width"])
            if image.shape != shape:
                raise ValueError("output frame of %s, expected %s" % (image.shape, shape))
        return {index: image for image, (index, _) in zip(images, pairs)}

    def stream(self, index, name):
        return self.arrays["f%d_%s" % (index, name)]

    def truth(self, index):
        return self.arrays["f%d_truth" % index].astype(np.float64)

    def sensor(self):
        return hm.Sensor(**self.targets["sensor"])

    def row_times(self):
        """First and last accepted beat of every row, keyed by (frame, row), for H, L and M"""
        rows = {"H": {}, "L": {}, "M": {}}
        with open(self.path("row_times.txt")) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 5 or fields[0] not in rows:
                    raise ValueError("bad line in row_times.txt: %s" % line.strip())
                rows[fields[0]][(int(fields[1]), int(fields[2]))] = (int(fields[3]), int(fields[4]))
        return rows


def ratio_of(cfg):
    return cfg["ratio"] / float(1 << hm.R_FRAC)


# TARGETS

def ready_drop(case):
    limit = case.targets.get("ready_drop", {}).get("max", 0)
    counts = {}
    for stream, name in (("HG", "ready_drop.txt"), ("LG", "ready_drop_lg.txt")):
        path = case.path(name)
        if not os.path.isfile(path):
            raise ValueError("%s is missing" % name)
        with open(path) as handle:
            counts[stream] = int(handle.read().split()[0])
    text = "ready_drop: HG %d, LG %d cycles (limit %d)" % (counts["HG"], counts["LG"], limit)
    return text, max(counts.values()) <= limit


def output_rate(case):
    """Idle clocks between the first and last output beat, and every row in W/P clocks"""
    rows = case.row_times()["M"]
    limit = case.targets.get("output_rate", {}).get("idle", 0)
    order = sorted(rows.values())
    beats = case.config["build"]["PIXELS_PER_CLOCK"]
    width = case.meta[0]["cfg"]["width"]
    row_clocks = width // beats
    broken = sum(1 for first, last in order if last - first + 1 != row_clocks)
    idle = sum(max(0, nxt[0] - prev[1] - 1) for prev, nxt in zip(order, order[1:]))
    span = order[-1][1] - order[0][0] + 1
    pixels = len(order) * width
    text = ("output_rate: %d rows, %d pixels in %d clocks (%.3f px/clk), %d idle clocks, %d rows "
            "longer than %d clocks (limit %d idle)" % (len(order), pixels, span, pixels / span, idle,
                                                      broken, row_clocks, limit))
    return text, idle <= limit and broken == 0


def linearity(case):
    """Every output within R/2 + 1 DN of the scene"""
    outputs = case.output_frames()
    texts = []
    passed = True
    for index, image in outputs.items():
        cfg = case.meta[index]["cfg"]
        ratio = ratio_of(cfg)
        limit = ratio / 2 + 1
        error = np.abs(image - case.truth(index))
        worst = float(error.max())
        misses = int(np.sum(error > limit))
        passed &= misses == 0
        texts.append("R %.4f max %.3f DN (limit %.3f), %d misses" % (ratio, worst, limit, misses))
    return "linearity: %s" % "; ".join(texts), passed and bool(outputs)


def noise(case):
    """Output deviation of static flat patches against the sensor, and the share of low wm"""
    target = case.targets["noise"]
    sensor = case.sensor()
    outputs = case.output_frames()
    texts = []
    passed = True
    low = 0
    pixels = 0
    for index, level in zip(target["frames"], target["levels"]):
        image = outputs[index].astype(np.float64)
        cfg = case.meta[index]["cfg"]
        spread = float(np.std(image))
        if target["regions"][str(index)] == "hg":
            sigma = float(sensor.sigma_hg(level))
            name = "σ_HG"
        else:
            sigma = float(sensor.sigma_lg_scaled(level))
            name = "R σ_LG"
        ratio = spread / sigma
        passed &= ratio <= target["ratio"]
        texts.append("%g e- std %.2f DN = %.3f %s" % (level, spread, ratio, name))
        low += int(np.sum(case.stream(index, "wm") < hm.WEIGHT_HALF))
        pixels += image.size
        if cfg["motion_en"] != 1:
            raise ValueError("pair %d runs with motion weighting off" % index)
    share = low / float(pixels)
    passed &= share <= target["low_wm"]
    texts.append("wm < 1/2 on %d of %d pixels (%.3f%%, limit %.1f%%)" % (
        low, pixels, 100 * share, 100 * target["low_wm"]))
    return "noise: %s (limit %.2f)" % ("; ".join(texts), target["ratio"]), passed


def motion_region(target, shape):
    region = np.zeros(shape, dtype=bool)
    top, bottom = target["rows"]
    for left in target["lefts"]:
        region[top:bottom, left:left + target["bar"]] = True
    grow = target["dilate"]
    return ndimage.binary_dilation(region, structure=np.ones((2 * grow + 1, 2 * grow + 1)))


def motion(case):
    """Pixels of the moving region within 4 sigma of the LG-time scene, motion on and off"""
    target = case.targets["motion"]
    sensor = case.sensor()
    outputs = case.output_frames()
    texts = []
    passed = True
    for state, index in (("on", target["on"]), ("off", target["off"])):
        truth = case.truth(index)
        region = motion_region(target, truth.shape)
        sigma = sensor.sigma_lg_scaled(truth)
        good = np.abs(outputs[index] - truth) <= target["sigmas"] * sigma
        share = float(np.mean(good[region]))
        if state == "on":
            passed &= share >= target["on_min"]
        else:
            passed &= share < target["off_max"]
        texts.append("motion %s %.2f%% of %d pixels" % (state, 100 * share, int(region.sum())))
    return "motion: %s within %g σ (limits ≥ %.0f%% on, < %.0f%% off)" % (
        "; ".join(texts), target["sigmas"], 100 * target["on_min"], 100 * target["off_max"]), passed


def accuracy(case):
    """Against the float model, with the bit-exact wm on the motion pairs"""
    target = case.targets.get("accuracy", {"mae": 0.5, "max": 2})
    shared = set(target.get("shared_wm", []))
    outputs = case.output_frames()
    errors = []
    for index, image in outputs.items():
        cfg = case.meta[index]["cfg"]
        wm = case.stream(index, "wm") if index in shared else None
        expected = hf.merge_frame(cfg, case.stream(index, "hg"), case.stream(index, "lg"),
                                  case.stream(index, "hg_flags"), case.stream(index, "lg_flags"), wm)
        errors.append(np.abs(image - expected).reshape(-1))
    errors = np.concatenate(errors)
    mae = float(errors.mean())
    worst = float(errors.max())
    text = ("accuracy: MAE %.3f DN (limit %.2f), max %.3f DN (limit %.2f) over %d pixels, "
            "%d pairs with the bit-exact wm" % (mae, target["mae"], worst, target["max"],
                                                errors.size, len(shared)))
    return text, mae <= target["mae"] and worst <= target["max"]


def line_delay(case):
    target = case.targets.get("line_delay", {})
    rows = case.row_times()
    after = []
    delays = []
    pairs = case.pairs()
    for index, meta in pairs:
        height = meta["cfg"]["height"]
        for row in range(height):
            keys = [(index, row), (index, min(row + WINDOW_ROWS_AHEAD, height - 1))]
            wanted = [("H", key) for key in keys] + [("L", key) for key in keys] + [("M", keys[0])]
            for side, key in wanted:
                if key not in rows[side]:
                    raise ValueError("frame %d row %d of %s missing in row_times.txt" % (
                        key[0], key[1], side))
            start = rows["M"][(index, row)][0]
            needed = max(rows["H"][keys[1]][1], rows["L"][keys[1]][1])
            after.append(start - needed)
            if row <= height - 1 - WINDOW_ROWS_AHEAD:
                delays.append(start - max(rows["H"][(index, row)][1], rows["L"][(index, row)][1]))
    if not delays:
        raise ValueError("no row to measure")
    row_clocks = pairs[0][1]["cfg"]["width"] // case.ppc
    expected = target.get("delay", LINE_DELAY_ROWS * row_clocks + LINE_LAT)
    lowest, highest = min(delays), max(delays)
    passed = min(after) >= target.get("after_min", 1) and lowest == highest == expected
    text = ("line_delay: output row after input row r + %d of both streams by %d to %d clocks; "
            "last beat of input row r to output row r %d to %d clocks (%d rows of %d clocks + %d) "
            "over %d rows (limits after %d, delay %d)" % (
                WINDOW_ROWS_AHEAD, min(after), max(after), lowest, highest, lowest // row_clocks,
                row_clocks, lowest % row_clocks, len(delays), target.get("after_min", 1), expected))
    return text, passed


MEASURES = {"ready_drop": ready_drop, "output_rate": output_rate, "linearity": linearity,
            "noise": noise, "motion": motion, "accuracy": accuracy, "line_delay": line_delay}


def main():
    targets.run_measures("HDR merge target measurements on testbench dumps",
                         "measure the bit-exact model's own output", HdrCaseData, MEASURES)


if __name__ == "__main__":
    main()
