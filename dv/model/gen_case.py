#!/usr/bin/env python3
import argparse
import importlib.util
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_model as m  # noqa: E402
from scenario import Scenario  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def scenario_path(name):
    if os.path.isfile(name):
        return name
    for ext in (".py", ".json"):
        path = os.path.join(CASE_DIR, name + ext)
        if os.path.isfile(path):
            return path
    raise SystemExit("no scenario named %s in dv/tests/cases" % name)


def load_scenario(name):
    path = scenario_path(name)
    case = os.path.splitext(os.path.basename(path))[0]
    scenario = Scenario(case)
    if path.endswith(".json"):
        with open(path) as handle:
            build_from_json(scenario, json.load(handle))
    else:
        spec = importlib.util.spec_from_file_location("case_" + case, path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        module.build(scenario)
    if not scenario.events or scenario.events[-1][0] != "E":
        scenario.end()
    return scenario


def build_from_json(scenario, spec):
    """JSON scenarios: build, plusargs, a program and frames of named scenes"""
    scenario.build.update(spec.get("build", {}))
    scenario.plusargs.update(spec.get("plusargs", {}))
    prog = spec["program"]
    scenario.program(**prog)
    scenes = scenario.scenes(spec.get("seed", "scene"))
    noise = spec.get("noise", 0)
    canvas = scenes.texture(prog["height"] + 16, prog["width"] + 16)
    for index in range(spec.get("frames", 2)):
        top, left = spec.get("motion", [0, 0])
        image = canvas[8 + top * index:8 + top * index + prog["height"],
                       8 + left * index:8 + left * index + prog["width"]]
        scenario.frame(scenes.noisy(image, noise))
    scenario.drain()
    scenario.check_results()


def hex_width(bits):
    return (bits + 3) // 4


def run_model(scenario):
    model = m.TnrModel(scenario.build)
    ppc = scenario.build["PIXELS_PER_CLOCK"]
    digits = hex_width(12 * ppc)
    head = []
    body = []
    for event in scenario.events:
        if event[0] == "Q":
            _, kind, addr, occurrence = event
            head.append("Q %s %x %d" % (kind, addr, occurrence))
            if kind == "RD":
                model.inject_read(addr, occurrence)
            else:
                model.inject_write(addr, occurrence)
    for event in scenario.events:
        kind = event[0]
        if kind == "W":
            model.write(event[1], event[2])
            body.append("W %03x %08x" % (event[1], event[2]))
        elif kind == "R":
            expected = model.read(event[1]) & event[2]
            body.append("R %03x %08x %08x" % (event[1], expected, event[2]))
        elif kind == "B":
            _, pixels, tuser, tlast, gap = event
            if len(pixels) != ppc:
                raise m.ModelError("beat of %d pixels at %d pixels per clock" % (len(pixels), ppc))
            data = 0
            for index, pixel in enumerate(pixels):
                data |= (pixel & 0xFFF) << (12 * index)
            model.beat(pixels, tuser, tlast)
            body.append("B %0*x %d %d %d" % (digits, data, tuser, tlast, gap))
        elif kind == "I":
            body.append("I %d" % event[1])
        elif kind == "D":
            model.drain()
            body.append("D")
        elif kind == "X":
            model.reset()
            body.append("X %d" % event[1])
        elif kind == "E":
            model.end()
            body.append("E")
    return model, head + body


def write_case(scenario, model, stim, out, drain_marks=True):
    os.makedirs(out, exist_ok=True)
    ppc = scenario.build["PIXELS_PER_CLOCK"]
    digits = hex_width(12 * ppc)
    config = {
        "case": scenario.name,
        "build": scenario.build,
        "plusargs": scenario.plusargs,
    }
    if scenario.measure:
        config["measure"] = scenario.measure
    if scenario.targets:
        config["targets"] = scenario.targets
    with open(os.path.join(out, "config.json"), "w") as handle:
        json.dump(config, handle, indent=2)
        handle.write("\n")
    with open(os.path.join(out, "stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(out, "expect.txt"), "w") as handle:
        for item in model.expect:
            if item == "X":
                handle.write("X\n")
            elif item == "D":
                if drain_marks:
                    handle.write("D\n")
            else:
                handle.write("%0*x %d %d\n" % (digits, item[0], item[1], item[2]))
    with open(os.path.join(out, "mem_expect.txt"), "w") as handle:
        for addr, value in model.memory_expect():
            handle.write("%x %032x\n" % (addr, value))
    with open(os.path.join(out, "model_vectors.txt"), "w") as handle:
        for vector in model.vectors:
            handle.write("%d %d %d %d %d\n" % vector)
    save_frames(model, os.path.join(out, "model_frames.npz"))


def save_frames(model, path):
    """Inputs, references and decisions of every frame, for the target measurements"""
    arrays = {}
    meta = []
    for index, frame in enumerate(model.frames):
        res = frame.result
        key = "f%d_" % index
        arrays[key + "input"] = frame.image.astype(np.int16)
        arrays[key + "output"] = res.out.astype(np.int16)
        arrays[key + "flags"] = res.out_flags
        arrays[key + "poisoned"] = res.poisoned
        arrays[key + "dy"] = res.dy.astype(np.int8)
        arrays[key + "dx"] = res.dx.astype(np.int8)
        cfg = dict(frame.cfg)
        meta.append({"number": frame.number, "partial": frame.partial, "cfg": cfg,
                     "status": getattr(frame, "status", 0)})
    arrays["meta"] = np.array(json.dumps(meta))
    np.savez_compressed(path, **arrays)


def main():
    parser = argparse.ArgumentParser(description="Generate a test case folder from a scenario")
    parser.add_argument("scenario")
    parser.add_argument("--out", required=True)
    parser.add_argument("--no-drain-marks", action="store_true",
                        help="leave the D lines out of expect.txt")
    args = parser.parse_args()
    scenario = load_scenario(args.scenario)
    model, stim = run_model(scenario)
    write_case(scenario, model, stim, args.out, drain_marks=not args.no_drain_marks)
    beats = sum(1 for item in model.expect if isinstance(item, tuple))
    print("%s: %d stimulus lines, %d expected beats, %d memory beats, %d frames" % (
        scenario.name, len(stim), beats, len(model.memory_expect()), len(model.frames)))


if __name__ == "__main__":
    main()
