#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stn_model as m  # noqa: E402
from scenario import CASE_DIR, TIMED_EVENTS, Scenario, load_module  # noqa: E402


def scenario_path(name, extensions=(".py", ".json")):
    if os.path.isfile(name):
        return name
    for ext in extensions:
        path = os.path.join(CASE_DIR, name + ext)
        if os.path.isfile(path):
            return path
    raise SystemExit("no scenario named %s in dv/tests/cases" % name)


def load_scenario(name, factory=Scenario, extensions=(".py", ".json")):
    path = scenario_path(name, extensions)
    case = os.path.splitext(os.path.basename(path))[0]
    scenario = factory(case)
    if path.endswith(".json"):
        with open(path) as handle:
            build_from_json(scenario, json.load(handle))
    else:
        load_module(path).build(scenario)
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


W1C_REGISTERS = (m.REG_IRQ_STATUS, m.REG_ERR_STATUS)


def uncertain_write(offset, beat):
    """A write completing in the cycle a frame's first beat is first presented"""
    return offset == 0


def place_timed(events, choice, uncertain=uncertain_write):
    """The events as the model takes them, with each timed write moved to the beat it is timed
    on. A write that uncertain() names, given its offset and the beat, may or may not be in the
    snapshot, so it goes before the beat for choice 0 and after it for choice 1."""
    beats = [i for i, event in enumerate(events) if event[0] == "B"]
    before, after = {}, {}
    ambiguous = 0
    placed = []
    seen_beats = 0
    for event in events:
        if event[0] == "B":
            seen_beats += 1
        if event[0] == "held":
            _, count, offset, addr, data = event
            target = seen_beats + count
            if target >= len(beats):
                raise m.ModelError("held write of 0x%03X after the last beat" % addr)
            before.setdefault(beats[target], []).append(("W", addr, data))
            continue
        if event[0] != "T":
            continue
        _, name, count, offset, kind, addr, data, _ = event
        if kind != "W" or (addr & 0xFFC) in W1C_REGISTERS:
            continue
        if name not in ("present", "accept"):
            raise m.ModelError("a timed write of 0x%03X must be timed on an input beat" % addr)
        target = seen_beats + count
        if target >= len(beats):
            raise m.ModelError("timed write of 0x%03X after the last beat" % addr)
        later = beats[target + 1:target + 1 + max(offset, 0)]
        if any(events[i][2] for i in later):
            raise m.ModelError("timed write of 0x%03X may land after the next frame start" % addr)
        if name == "present" and offset < 0:
            side = before
        elif name == "present" and uncertain(offset, events[beats[target]]):
            ambiguous += 1
            side = before if choice == 0 else after
        else:
            side = after
        side.setdefault(beats[target], []).append(("W", addr, data))
    if ambiguous > 1:
        raise m.ModelError("more than one timed write of uncertain effect")
    for index, event in enumerate(events):
        if event[0] in ("T", "held"):
            continue
        placed.extend(before.get(index, []))
        placed.append(event)
        placed.extend(after.get(index, []))
    return placed, ambiguous


def simulate(scenario, events):
    model = m.TnrModel(scenario.build)
    reads = []
    for event in events:
        if event[0] == "Q":
            _, kind, addr, occurrence = event
            if kind == "RD":
                model.inject_read(addr, occurrence)
            else:
                model.inject_write(addr, occurrence)
    for event in events:
        kind = event[0]
        if kind == "W":
            model.write(event[1], event[2])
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
        elif kind == "E":
            model.end()
    return model, reads


def merge_expect(first, second):
    """Both runs with the span where they differ given as two alternatives"""
    if first == second:
        return list(first)
    if len(first) != len(second):
        raise m.ModelError("the alternatives differ in length")
    differ = [i for i, (a, b) in enumerate(zip(first, second)) if a != b]
    low, high = differ[0], differ[-1] + 1
    for a, b in zip(first[low:high], second[low:high]):
        if isinstance(a, str) or isinstance(b, str):
            if a != b or a == "X":
                raise m.ModelError("the alternatives differ in shape")
    return first[:low] + [("A", high - low)] + first[low:high] + second[low:high] + first[high:]


class PacedSink:
    """Sink pacing and held-beat writes, for the block benches that take S and P lines"""

    def pace_sink(self, period, offset=None):
        """The sink takes one beat every period clocks, from now or from offset clocks after the
        next beat is presented. Period 0 ends the pacing."""
        if period < 0 or (offset is not None and offset < 0):
            raise ValueError("sink pacing %d from %s" % (period, offset))
        self.events.append(("S", period, offset))

    def write_held(self, offset, addr, data):
        """APB write completing offset clocks after the next beat is presented, while that beat
        still waits at the port, so it is in the snapshot of a frame the beat starts. The
        testbench fails the case when the beat is taken earlier."""
        if offset < 2:
            raise ValueError("a held-beat write completes 2 clocks after the presentation at the earliest")
        self.events.append(("P", offset, addr, data & 0xFFFFFFFF))


def check_held_write(events, index):
    """A held-beat write goes to the model ahead of its beat, so nothing else may come between"""
    following = [event[0] for event in events[index + 1:] if event[0] != "S"]
    if not following or following[0] != "B":
        raise m.ModelError("a held-beat write of 0x%03X must come right before its beat" % events[index][2])


def paced_line(event):
    """stim.txt line of an S or P event"""
    if event[0] == "S":
        return "S %d" % event[1] if event[2] is None else "S %d %d" % event[1:]
    return "P %d %03x %08x" % event[1:]


def stim_lines(events, reads, masks, digits):
    """stim.txt lines of the events, each read expecting its model value under its mask"""
    body = []
    read_index = 0
    for event in events:
        kind = event[0]
        if kind == "W":
            line = "W %03x %08x" % (event[1], event[2])
            if len(event) > 3 and event[3] != 0xF:
                line += " %x" % event[3]
            body.append(line)
        elif kind == "R":
            mask = event[2] & masks[read_index]
            body.append("R %03x %08x %08x" % (event[1], reads[read_index] & mask, mask))
            read_index += 1
        elif kind == "B":
            _, pixels, tuser, tlast, gap = event
            data = 0
            for index, pixel in enumerate(pixels):
                data |= (pixel & 0xFFF) << (12 * index)
            body.append("B %0*x %d %d %d" % (digits, data, tuser, tlast, gap))
        elif kind == "I":
            body.append("I %d" % event[1])
        elif kind == "D":
            body.append("D")
        elif kind == "X":
            presenting = len(event) > 2 and event[2]
            body.append("X %d %d" % (event[1], event[2]) if presenting else "X %d" % event[1])
        elif kind == "T":
            _, name, count, offset, access, addr, data, mask = event
            line = "T %s %d %d %s %03x %08x" % (TIMED_EVENTS[name], count, offset, access, addr, data)
            body.append(line + (" %08x" % mask if access == "R" else ""))
        elif kind == "held":
            body.append("P %d %d %03x %08x" % event[1:])
        elif kind == "S":
            body.append("S %d %d" % event[1:])
        elif kind == "G":
            body.append("G %d %d %d" % event[1:])
        elif kind == "K":
            body.append("K %d" % event[1])
        elif kind == "H":
            body.append("H %d %d" % event[1:])
        elif kind == "E":
            body.append("E")
    return body


def run_model(scenario):
    placed, ambiguous = place_timed(scenario.events, 0)
    model, reads = simulate(scenario, placed)
    masks = [0xFFFFFFFF] * len(reads)
    expect = model.expect
    memory = model.memory_expect()
    if ambiguous:
        other, other_reads = simulate(scenario, place_timed(scenario.events, 1)[0])
        masks = [~(a ^ b) & 0xFFFFFFFF for a, b in zip(reads, other_reads)]
        expect = merge_expect(model.expect, other.expect)
        memory = sorted(set(memory) & set(other.memory_expect()))
    model.merged_expect = expect
    model.merged_memory = memory

    ppc = scenario.build["PIXELS_PER_CLOCK"]
    digits = hex_width(12 * ppc)
    head = []
    for event in scenario.events:
        if event[0] == "Q":
            _, kind, addr, occurrence = event
            head.append("Q %s %x %d" % (kind, addr, occurrence))
    body = stim_lines(scenario.events, reads, masks, digits)
    return model, head + body


def write_case(scenario, model, stim, out, drain_marks=True):
    ppc = scenario.build["PIXELS_PER_CLOCK"]
    config = {
        "case": scenario.name,
        "build": scenario.build,
        "plusargs": scenario.plusargs,
    }
    write_stimulus(scenario, model, stim, out, config, hex_width(12 * ppc), drain_marks)
    with open(os.path.join(out, "mem_expect.txt"), "w") as handle:
        for addr, value in model.merged_memory:
            handle.write("%x %032x\n" % (addr, value))
    with open(os.path.join(out, "model_vectors.txt"), "w") as handle:
        for vector in model.vectors:
            handle.write("%d %d %d %d %d\n" % vector)
    save_frames(model, os.path.join(out, "model_frames.npz"))


def write_stimulus(scenario, model, stim, out, config, digits, drain_marks):
    """config.json, stim.txt and expect.txt of a case folder"""
    os.makedirs(out, exist_ok=True)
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
        for item in model.merged_expect:
            if item[0] == "A":
                handle.write("A %d\n" % item[1])
            elif item == "X":
                handle.write("X\n")
            elif item == "D":
                if drain_marks:
                    handle.write("D\n")
            else:
                handle.write("%0*x %d %d\n" % (digits, item[0], item[1], item[2]))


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
        scenario.name, len(stim), beats, len(model.merged_memory), len(model.frames)))


if __name__ == "__main__":
    main()
