#!/usr/bin/env python3
import os
import sys

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_dm_float  # noqa: E402
import stn_dm_model as dm  # noqa: E402
import targets  # noqa: E402

BORDER = 4                       # pixels left out of the image measurements
ROWS_IN_BEFORE_OUT = 7           # output row r waits for input row min(r + 7, H - 1)
ROWS_IN_FLIGHT = 10              # unstalled flow: output row r leaves while input row r + 10 arrives


class DmCaseData(targets.CaseData):
    def beat_pixels(self, data):
        """(R, G, B) of every pixel of a beat"""
        pixels = []
        for i in range(self.ppc):
            pixel = data >> (36 * i)
            pixels.append((pixel & 0xFFF, (pixel >> 12) & 0xFFF, (pixel >> 24) & 0xFFF))
        return pixels

    def output_frames(self):
        """(H, W, 3) RGB of every complete output frame"""
        images = super().output_frames()
        targets.check_frames(self, images)
        return images

    def row_times(self):
        """First and last accepted beat of every row, keyed by (frame, row), for each side"""
        rows = {"S": {}, "M": {}}
        with open(self.path("row_times.txt")) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 5 or fields[0] not in rows:
                    raise ValueError("bad line in row_times.txt: %s" % line.strip())
                key = (int(fields[1]), int(fields[2]))
                rows[fields[0]][key] = (int(fields[3]), int(fields[4]))
        return rows["S"], rows["M"]


# REFERENCES

def bilinear(raw, phase):
    """Bilinear demosaic of a mosaic, mirrored about the edge pixels"""
    raw = np.asarray(raw, dtype=np.float64)
    red, blue = dm.site_masks(raw.shape[0], raw.shape[1], phase)
    green = ~(red | blue)
    cross = np.array([[0, 1, 0], [1, 4, 1], [0, 1, 0]]) / 4.0
    box = np.array([[1, 2, 1], [2, 4, 2], [1, 2, 1]]) / 4.0
    planes = []
    for mask, kernel in ((red, box), (green, cross), (blue, box)):
        planes.append(ndimage.convolve(np.where(mask, raw, 0.0), kernel, mode="mirror"))
    return np.stack(planes, axis=2)


def inner(image):
    return image[BORDER:-BORDER, BORDER:-BORDER]


def cpsnr(image, truth):
    error = inner(np.asarray(image, dtype=np.float64) - truth)
    return 10 * np.log10(dm.PIX_MAX ** 2 / np.mean(error ** 2))


def transition_width(profile):
    """10% to 90% distance of a monotonic step, interpolated between pixels"""
    low = np.mean(profile[:len(profile) // 4])
    high = np.mean(profile[-(len(profile) // 4):])
    span = high - low
    if span <= 0:
        raise ValueError("the step does not rise")
    level = (profile - low) / span

    def crossing(fraction):
        index = int(np.argmax(level >= fraction))
        if index == 0:
            raise ValueError("no crossing of %.0f%%" % (100 * fraction))
        before, after = level[index - 1], level[index]
        return index - 1 + (fraction - before) / (after - before)

    return crossing(0.9) - crossing(0.1)


# TARGETS

def cpsnr_gain(case):
    target = case.targets["cpsnr"]
    outputs = case.output_frames()
    texts = []
    passed = True
    for index, name in zip(target["frames"], target["names"]):
        truth = case.arrays["f%d_truth" % index].astype(np.float64)
        phase = case.meta[index]["cfg"]["phase"]
        block = cpsnr(outputs[index], truth)
        reference = cpsnr(bilinear(case.model_array(index, "input"), phase), truth)
        gain = block - reference
        passed &= gain >= target["gain"]
        texts.append("%s %.2f dB against bilinear %.2f dB (%+.2f)" % (name, block, reference, gain))
    return "cpsnr: %s (limit %+.1f dB each)" % ("; ".join(texts), target["gain"]), passed


def chroma_noise(case):
    target = case.targets["chroma_noise"]
    outputs = case.output_frames()
    texts = []
    passed = True
    for name, channel in (("R-G", 0), ("B-G", 2)):
        spread = {}
        for state in ("off", "on"):
            image = inner(outputs[target["flat_" + state]]).astype(np.float64)
            spread[state] = float(np.std(image[:, :, channel] - image[:, :, 1]))
        ratio = spread["on"] / spread["off"]
        passed &= ratio <= target["ratio"]
        texts.append("std %s %.2f DN on, %.2f DN off (ratio %.3f)" % (
            name, spread["on"], spread["off"], ratio))
    widths = {}
    for state in ("off", "on"):
        image = outputs[target["step_" + state]].astype(np.float64)
        profile = np.mean(image[BORDER:-BORDER, :, 0] - image[BORDER:-BORDER, :, 1], axis=0)
        widths[state] = transition_width(profile)
    widening = widths["on"] - widths["off"]
    passed &= widening <= target["widening"]
    texts.append("R-G step 10-90%% width %.2f px on, %.2f px off (%+.2f px)" % (
        widths["on"], widths["off"], widening))
    return "chroma_noise: %s (limits ratio %.2f, widening %.1f px)" % (
        "; ".join(texts), target["ratio"], target["widening"]), passed


def accuracy(case):
    target = case.targets.get("accuracy", {"mae": 0.5, "max": 2})
    outputs = case.output_frames()
    errors = []
    complete = [(index, meta) for index, meta in enumerate(case.meta) if not meta["partial"]]
    for image, (index, meta) in zip(outputs, complete):
        expected = stn_dm_float.demosaic(case.model_array(index, "input"), meta["cfg"],
                                         case.model_array(index, "green_decision"),
                                         case.model_array(index, "diagonal"),
                                         case.model_array(index, "pairs"))
        errors.append(np.abs(image - expected).reshape(-1))
    errors = np.concatenate(errors)
    mae = float(errors.mean())
    worst = float(errors.max())
    text = "accuracy: MAE %.3f DN (limit %.2f), max %.3f DN (limit %.2f) over %d samples" % (
        mae, target["mae"], worst, target["max"], errors.size)
    return text, mae <= target["mae"] and worst <= target["max"]


def line_delay(case):
    target = case.targets.get("line_delay", {})
    inputs, outputs = case.row_times()
    frames = [meta["cfg"] for meta in case.meta]
    seen = 1 + max(frame for frame, _ in inputs)
    if seen != len(frames):
        raise ValueError("%d input frames in row_times.txt, %d in the case" % (seen, len(frames)))
    after = []
    delays = []
    for index, cfg in enumerate(frames):
        height = cfg["height"]
        for row in range(height):
            if (index, row) not in inputs or (index, row) not in outputs:
                raise ValueError("frame %d row %d missing in row_times.txt" % (index, row))
            needed = min(row + ROWS_IN_BEFORE_OUT, height - 1)
            after.append(outputs[(index, row)][0] - inputs[(index, needed)][1])
            if row + ROWS_IN_FLIGHT < height and (index > 0 or row >= ROWS_IN_FLIGHT):
                delays.append(outputs[(index, row)][0] - inputs[(index, row)][0])
    if not delays:
        raise ValueError("no interior row to measure")
    row_clocks = frames[0]["width"] // case.ppc
    lowest, highest = min(delays), max(delays)
    passed = min(after) >= target.get("after_min", 1)
    if "delay" in target:
        passed &= lowest == highest == target["delay"]
        limit = "limits after %d, delay %d" % (target.get("after_min", 1), target["delay"])
    else:
        passed &= lowest == highest
        limit = "limits after %d, delay constant" % target.get("after_min", 1)
    text = ("line_delay: output row after input row r + %d in %d to %d clocks; input row to output "
            "row %d to %d clocks (%d rows of %d clocks + %d) over %d rows (%s)" % (
                ROWS_IN_BEFORE_OUT, min(after), max(after), lowest, highest, lowest // row_clocks,
                row_clocks, lowest % row_clocks, len(delays), limit))
    return text, passed


MEASURES = {"ready_drop": targets.ready_drop, "cpsnr": cpsnr_gain, "chroma_noise": chroma_noise,
            "accuracy": accuracy, "line_delay": line_delay}


def main():
    targets.run_measures("Demosaic target measurements on testbench dumps",
                         "measure the bit-exact model's own output", DmCaseData, MEASURES)


if __name__ == "__main__":
    main()
