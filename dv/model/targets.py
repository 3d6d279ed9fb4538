#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_float  # noqa: E402
import stn_model as m  # noqa: E402


class CaseData:
    def __init__(self, folder, use_model):
        self.folder = folder
        self.use_model = use_model
        with open(os.path.join(folder, "config.json")) as handle:
            self.config = json.load(handle)
        self.ppc = self.config["build"]["PIXELS_PER_CLOCK"]
        self.targets = self.config.get("targets", {})
        data = np.load(os.path.join(folder, "model_frames.npz"))
        self.meta = json.loads(str(data["meta"]))
        self.arrays = data

    @property
    def search_range(self):
        return self.config["build"]["SEARCH_RANGE"]

    def path(self, name):
        return os.path.join(self.folder, name)

    def model_array(self, index, name):
        return self.arrays["f%d_%s" % (index, name)].astype(np.int64)

    def output_beats(self):
        """Received beats, or the expected ones when measuring the model"""
        name = "expect.txt" if self.use_model else "out_beats.txt"
        beats = []
        with open(self.path(name)) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 3:
                    beats.append((int(fields[0], 16), int(fields[1]), int(fields[2])))
        return beats

    def beat_pixels(self, data):
        return [(data >> (12 * i)) & 0xFFF for i in range(self.ppc)]

    def output_frames(self):
        frames = []
        rows = []
        row = []
        for data, tuser, tlast in self.output_beats():
            if tuser and (rows or row):
                frames.append(rows)
                rows, row = [], []
            row.extend(self.beat_pixels(data))
            if tlast:
                rows.append(row)
                row = []
        if rows:
            frames.append(rows)
        images = []
        for rows in frames:
            if len({len(r) for r in rows}) != 1:
                raise ValueError("ragged rows in the output")
            images.append(np.array(rows, dtype=np.int64))
        return images

    def vectors(self):
        name = "model_vectors.txt" if self.use_model else "vectors.txt"
        seen = {}
        order = []
        with open(self.path(name)) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 5:
                    continue
                row, col, dy, dx, poisoned = (int(v) for v in fields)
                if row not in seen:
                    seen[row] = {}
                    order.append(row)
                seen[row].setdefault(col, (dy, dx, poisoned))
        return [seen[row] for row in order]


def check_frames(case, outputs):
    frames = [meta for meta in case.meta if not meta["partial"]]
    if len(outputs) != len(frames):
        raise ValueError("%d output frames, %d expected" % (len(outputs), len(frames)))
    for image, meta in zip(outputs, frames):
        if image.shape[:2] != (meta["cfg"]["height"], meta["cfg"]["width"]):
            raise ValueError("output frame of %s, expected %dx%d" % (
                image.shape[:2], meta["cfg"]["height"], meta["cfg"]["width"]))


# TARGETS

def ready_drop(case):
    limit = case.targets.get("ready_drop", {}).get("max", 0)
    with open(case.path("ready_drop.txt")) as handle:
        count = int(handle.read().split()[0])
    return "ready_drop: %d cycles (limit %d)" % (count, limit), count <= limit


def variance(case):
    target = case.targets["variance"]
    a = target["a"]
    skip = target["skip_frames"]
    outputs = case.output_frames()
    check_frames(case, outputs)
    steady = np.array([img - img.mean() for img in outputs[skip:]], dtype=np.float64)
    measured = float(np.mean(steady ** 2))
    inputs = np.array([case.model_array(i, "input") for i in range(skip, len(outputs))],
                      dtype=np.float64)
    input_var = float(np.mean([(img - img.mean()) ** 2 for img in inputs]))
    expected = a / (2 - a) * input_var
    error = abs(measured - expected) / expected
    text = ("variance: %.2f DN^2 over frames %d to %d, expected %.2f (a = %.3f, input sigma %.2f, "
            "nominal %.2f), off by %.1f%% (limit %.0f%%)" % (
                measured, skip, len(outputs) - 1, expected, a, input_var ** 0.5, target["sigma"],
                100 * error, 100 * target["tolerance"]))
    return text, error <= target["tolerance"]


def accuracy(case):
    target = case.targets.get("accuracy", {"mae": 0.5, "max": 2})
    outputs = case.output_frames()
    check_frames(case, outputs)
    errors = []
    previous = None
    for index, (image, meta) in enumerate(zip(outputs, case.meta)):
        cfg = meta["cfg"]
        reference = previous if cfg["ref_valid"] else None
        if cfg["ref_valid"] and previous is None:
            raise ValueError("frame %d is blended without a previous frame" % index)
        expected = stn_float.filter_frame(
            case.model_array(index, "input"), cfg, reference, case.model_array(index, "dy"),
            case.model_array(index, "dx"), case.arrays["f%d_flags" % index],
            case.arrays["f%d_poisoned" % index])
        errors.append(np.abs(image - expected).reshape(-1))
        previous = image
    errors = np.concatenate(errors)
    mae = float(errors.mean())
    worst = float(errors.max())
    text = "accuracy: MAE %.3f DN (limit %.2f), max %.3f DN (limit %.2f) over %d pixels" % (
        mae, target["mae"], worst, target["max"], errors.size)
    return text, mae <= target["mae"] and worst <= target["max"]


def motion(case):
    target = case.targets["motion"]
    rows_seen = case.vectors()
    good = 0
    total = 0
    cursor = 0
    for index, meta in enumerate(case.meta):
        height, width = meta["cfg"]["height"], meta["cfg"]["width"]
        rows, cols = m.block_grid(height, width)
        block_rows = rows_seen[cursor:cursor + rows]
        cursor += rows
        if index < target.get("first_frame", 1):
            continue
        if len(block_rows) != rows:
            raise ValueError("vectors of frame %d are missing" % index)
        true_dy, true_dx = target["vectors"][index]
        for k in range(1, rows - 1):
            for j in range(1, cols - 1):
                total += 1
                vector = block_rows[k].get(j)
                if vector is not None and vector[0] == true_dy and vector[1] == true_dx:
                    good += 1
    fraction = good / total if total else 0.0
    text = "motion: %d of %d interior blocks (%.1f%%) on the true vector (limit %.0f%%)" % (
        good, total, 100 * fraction, 100 * target["min_fraction"])
    return text, total > 0 and fraction >= target["min_fraction"]


MEASURES = {"ready_drop": ready_drop, "variance": variance, "accuracy": accuracy, "motion": motion}


def run_measures(description, model_help, case_class, measures):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("case", help="case folder")
    parser.add_argument("--measure", nargs="*", help="default: the case's own list")
    parser.add_argument("--model", action="store_true", help=model_help)
    args = parser.parse_args()
    case = case_class(args.case, args.model)
    names = args.measure or case.config.get("measure", [])
    failed = 0
    for name in names:
        try:
            text, passed = measures[name](case)
        except (OSError, ValueError, KeyError, IndexError) as error:
            text, passed = "%s: cannot measure (%s)" % (name, error), False
        print("%s %s" % (text, "PASS" if passed else "FAIL"))
        failed += not passed
    if not names:
        print("no target measurement in this case FAIL")
        failed = 1
    sys.exit(1 if failed else 0)


def main():
    run_measures("Target measurements on testbench dumps",
                 "measure the reference model's own output and vectors", CaseData, MEASURES)


if __name__ == "__main__":
    main()
