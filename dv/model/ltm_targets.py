#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ltm_scenario as ls  # noqa: E402
import targets  # noqa: E402

CONTRAST_MARGIN = 64             # interior pixels keep this far from the region boundary
EDGE_MARGIN = 16                 # and from the frame edges
HALO_REACH = 64                  # overshoot is looked for this far beside the step
PLATEAU_SPAN = 64                # plateau columns, beyond the reach
START_WAIT = 4                   # q of a start beat answered with a context free


class LtmCaseData(targets.CaseData):
    def beat_pixels(self, data):
        return [(data >> (12 * i)) & 0xFFF for i in range(self.ppc)]

    def frames(self):
        """Meta of every frame that left a whole output frame"""
        return [(index, meta) for index, meta in enumerate(self.meta) if not meta["partial"]]

    def output_frames(self):
        """Output frames as received, checked against the geometry of every complete frame"""
        images = super().output_frames()
        frames = self.frames()
        if len(images) != len(frames):
            raise ValueError("%d output frames, %d expected" % (len(images), len(frames)))
        for image, (_, meta) in zip(images, frames):
            shape = (meta["cfg"]["height"], meta["cfg"]["width"])
            if image.shape != shape:
                raise ValueError("output frame of %s, expected %s" % (image.shape, shape))
        return {index: image for image, (index, _) in zip(images, frames)}

    def input(self, index):
        return self.model_array(index, "input")

    def source_idle(self):
        """Per frame in stimulus order, the idle source clocks between its start beat and each of
        its beats, from the gaps of the B lines and the I lines. None once another line has held
        the source for a time that the stimulus does not give."""
        frames = []
        idle = 0
        with open(self.path("stim.txt")) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "B":
                    if int(fields[2]):
                        frames.append([])
                        idle = 0
                    if not frames:
                        raise ValueError("stim.txt line %d: a beat before the first tuser" % number)
                    frames[-1].append(idle)
                    if idle is not None:
                        idle += int(fields[4])
                elif fields[0] == "I":
                    if idle is not None:
                        idle += int(fields[1])
                else:
                    idle = None
        if len(frames) != len(self.meta) or any(meta["cfg"]["missing_sof"] for meta in self.meta):
            raise ValueError("%d tuser beats for %d frames" % (len(frames), len(self.meta)))
        return frames

    def row_times(self):
        """First and last accepted beat of every row, keyed by (frame, row), for S and M"""
        rows = {"S": {}, "M": {}}
        with open(self.path("row_times.txt")) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 5 or fields[0] not in rows:
                    raise ValueError("bad line in row_times.txt: %s" % line.strip())
                rows[fields[0]][(int(fields[1]), int(fields[2]))] = (int(fields[3]), int(fields[4]))
        return rows


# TARGETS
def output_rate(case):
    """Idle clocks between the first and last output beat, and every row in W/P clocks"""
    rows = case.row_times()["M"]
    limit = case.targets.get("output_rate", {}).get("idle", 0)
    order = sorted(rows.values())
    width = case.meta[0]["cfg"]["width"]
    row_clocks = width // case.ppc
    broken = sum(1 for first, last in order if last - first + 1 != row_clocks)
    idle = sum(max(0, after[0] - before[1] - 1) for before, after in zip(order, order[1:]))
    span = order[-1][1] - order[0][0] + 1
    pixels = len(order) * width
    text = ("output_rate: %d rows, %d pixels in %d clocks (%.3f px/clk), %d idle clocks, %d rows "
            "longer than %d clocks (limit %d idle)" % (len(order), pixels, span, pixels / span, idle,
                                                      broken, row_clocks, limit))
    return text, idle <= limit and broken == 0


def identity(case):
    """Every output pixel equal to the input scaled down by 16 with the output rounding"""
    outputs = case.output_frames()
    texts = []
    passed = bool(outputs)
    for index, image in outputs.items():
        expected = ls.identity_output(case.input(index))
        wrong = int(np.sum(image != expected))
        worst = int(np.max(np.abs(image - expected)))
        passed &= wrong == 0
        texts.append("frame %d: %d of %d pixels differ, max %d DN" % (index, wrong, image.size, worst))
    return "identity: %s (limit 0 pixels)" % "; ".join(texts), passed


def accuracy(case):
    """Against the floating-point model of the same pyramid, tables and gain"""
    import stn_ltm_float  # noqa: PLC0415

    target = case.targets.get("accuracy", {"mae": 0.5, "max": 2})
    outputs = case.output_frames()
    errors = []
    for index, image in outputs.items():
        cfg = case.meta[index]["cfg"]
        expected = ls.float_output(stn_ltm_float, case.input(index), cfg,
                                   case.model_array(index, "pad_start"))
        errors.append(np.abs(image - expected).reshape(-1))
    errors = np.concatenate(errors)
    mae = float(errors.mean())
    worst = float(errors.max())
    text = "accuracy: MAE %.3f DN (limit %.2f), max %.3f DN (limit %.2f) over %d pixels" % (
        mae, target["mae"], worst, target["max"], errors.size)
    return text, mae <= target["mae"] and worst <= target["max"]


def interior(mask):
    """Pixels of a region at least CONTRAST_MARGIN from any other region and EDGE_MARGIN from the
    frame edges"""
    height, width = mask.shape
    keep = mask.copy()
    for shift in range(1, CONTRAST_MARGIN + 1):
        keep[:, shift:] &= mask[:, :-shift]
        keep[:, :-shift] &= mask[:, shift:]
        keep[shift:, :] &= mask[:-shift, :]
        keep[:-shift, :] &= mask[shift:, :]
    edge = np.zeros_like(mask)
    edge[EDGE_MARGIN:height - EDGE_MARGIN, EDGE_MARGIN:width - EDGE_MARGIN] = True
    return keep & edge


def local_contrast(case):
    """Texture contrast kept in both regions, and their means compressed to the tone curve's slope"""
    target = case.targets["local_contrast"]
    outputs = case.output_frames()
    index = target["frame"]
    image = outputs[index].astype(np.float64)
    source = case.input(index).astype(np.float64)
    bright = np.zeros(image.shape, dtype=bool)
    bright[:, target["boundary"]:] = True
    texts = []
    passed = True
    means = {}
    for name, mask in (("dark", ~bright), ("bright", bright)):
        inside = interior(mask)
        contrast_in = source[inside].std() / source[inside].mean()
        contrast_out = image[inside].std() / image[inside].mean()
        change = contrast_out / contrast_in - 1
        means[name] = image[inside].mean()
        passed &= abs(change) <= target["contrast"]
        texts.append("%s contrast %.4f in, %.4f out (%+.1f%%) over %d pixels" % (
            name, contrast_in, contrast_out, 100 * change, int(inside.sum())))
    ratio = means["bright"] / means["dark"]
    error = ratio / target["ratio"] - 1
    passed &= abs(error) <= target["ratio_error"]
    texts.append("means %.1f and %.1f DN, ratio %.2f against %.0f (%+.1f%%)" % (
        means["dark"], means["bright"], ratio, target["ratio"], 100 * error))
    return "local_contrast: %s (limits %.0f%% contrast, %.0f%% ratio)" % (
        "; ".join(texts), 100 * target["contrast"], 100 * target["ratio_error"]), passed


def overshoot(image, edge):
    """Peak deviation in DN of the mean column profile from its plateau within HALO_REACH columns
    of the step, on the dark and the bright side"""
    profile = image[EDGE_MARGIN:-EDGE_MARGIN].astype(np.float64).mean(axis=0)
    result = []
    for side in (-1, 1):
        if side < 0:
            near = profile[edge - HALO_REACH:edge]
            far = profile[edge - HALO_REACH - PLATEAU_SPAN:edge - HALO_REACH]
        else:
            near = profile[edge:edge + HALO_REACH]
            far = profile[edge + HALO_REACH:edge + HALO_REACH + PLATEAU_SPAN]
        result.append(float(np.max(np.abs(near - np.mean(far)))))
    return result


def halo(case):
    """Overshoot beside a step, the larger of its two sides, with detail-compressing remaps against
    identity remaps"""
    target = case.targets["halo"]
    outputs = case.output_frames()
    edge = target["edge"]
    shots = {name: overshoot(outputs[target[name]], edge) for name in ("compressed", "identity")}
    worst = {name: max(values) for name, values in shots.items()}
    share = worst["compressed"] / worst["identity"] if worst["identity"] > 0 else float("inf")
    text = ("halo: overshoot %.1f DN (%.1f dark side, %.1f bright side) with compressing remaps, "
            "%.1f DN (%.1f and %.1f) with identity remaps, ratio %.3f (limit %.2f)" % (
                worst["compressed"], shots["compressed"][0], shots["compressed"][1],
                worst["identity"], shots["identity"][0], shots["identity"][1], share, target["ratio"]))
    return text, share <= target["ratio"] and worst["identity"] > 0


def line_delay(case):
    """Every output row r after input row min(r + D, H - 1), and in unstalled flow the pipeline
    latency plus the frame start wait q from the last beat of input row r + D to the first beat of
    output row r. q is START_WAIT less the source's idle clocks since the frame's start beat."""
    target = case.targets["line_delay"]
    ahead = target["rows"]
    latency = target.get("latency", ls.LINE_LAT)
    rows = case.row_times()
    idle = case.source_idle()
    after = []
    misses = []
    delays = []
    waits = []
    frames = case.frames()
    for index, meta in frames:
        height = meta["cfg"]["height"]
        row_beats = meta["cfg"]["width"] // case.ppc
        for row in range(height):
            needed = (index, min(row + ahead, height - 1))
            for side, key in (("S", needed), ("S", (index, row)), ("M", (index, row))):
                if key not in rows[side]:
                    raise ValueError("frame %d row %d of %s missing in row_times.txt" % (key[0], key[1], side))
            start = rows["M"][(index, row)][0]
            after.append(start - rows["S"][needed][1])
            if row + ahead <= height - 1:
                gaps = idle[index][(row + ahead + 1) * row_beats - 1]
                if gaps is None:
                    raise ValueError("frame %d: the source is held inside the frame" % index)
                wait = max(0, START_WAIT - gaps)
                delays.append(start - rows["S"][needed][1])
                waits.append(wait)
                if delays[-1] != latency + wait:
                    misses.append((index, row))
    if not delays:
        raise ValueError("no row to measure")
    row_clocks = frames[0][1]["cfg"]["width"] // case.ppc
    passed = min(after) >= target.get("after_min", 1) and not misses
    text = ("line_delay: output row r after input row min(r + %d, H - 1) by %d to %d clocks; last "
            "beat of input row r + %d to output row r %d to %d clocks over %d rows of %d clocks, "
            "%d rows off (limits after %d, delay %d + q, q %d to %d)" % (
                ahead, min(after), max(after), ahead, min(delays), max(delays), len(delays),
                row_clocks, len(misses), target.get("after_min", 1), latency, min(waits), max(waits)))
    return text, passed


def histograms(case):
    """Each frame's base histogram as the model gives it, summed, against the base's size"""
    texts = []
    passed = True
    for index, meta in case.frames():
        total = sum(meta["stats"]["histogram"])
        size = meta["base_size"]
        passed &= total == size[0] * size[1]
        texts.append("frame %d %d counts for a base of %d x %d" % (index, total, size[1], size[0]))
    return "histograms: %s" % "; ".join(texts), passed


MEASURES = {"ready_drop": targets.ready_drop, "output_rate": output_rate, "identity": identity,
            "accuracy": accuracy, "local_contrast": local_contrast, "halo": halo,
            "line_delay": line_delay, "histograms": histograms}


def main():
    targets.run_measures("Tone mapper target measurements on testbench dumps",
                         "measure the bit-exact model's own output", LtmCaseData, MEASURES)


if __name__ == "__main__":
    main()
