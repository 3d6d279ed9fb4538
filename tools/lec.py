#!/usr/bin/env python3
"""Prove a netlist of stn_top, stn_dm_top or stn_hdr_top equal to the RTL at the same build parameters with
eqcheck. gatesyn writes the RTL as the word-level reference, the netlist is copied without the
layout's physical-only cells, and the job compares both, fakeram macros at their pins."""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eq_common import CELL_LIBS, LIB_DIR, MACRO_LIBS, MACROS, ROOT, quoted, rtl_sources, run  # noqa: E402

TOP = "stn_top"
UNITS = ["stn_regs", "stn_ingress", "stn_band", "stn_me", "stn_snr", "stn_tnr", "stn_wr", "stn_refrd"]

# A kept module built at parameters is written as name__hash, and a place built unlike the
# others as name$N or name__hash$N
VARIANT = re.compile(r"^(\w+?)(__[0-9a-f]+)?(\$\d+)?$")
INSTANCE = re.compile(r"^(\s*)(\S+)(\s+)(\\\S+\s|\w+)(\s*\()", re.M)
BOX_PARAMETERS = re.compile(r"^// (\S+): (\w+) #\((.*)\)\s*$")

# Cells without logic that the layout adds: taps, fillers and decaps
PHYSICAL_CELL = re.compile(r"^(TAPCELL|FILLER|DECAP)\w*_ASAP7_75t_[RLS]L?$")
# Findings of the reference that a pass under golden_x: free does not cover by itself
X_FINDINGS = ("x", "z", "undriven", "full_case", "parallel_case")



# NETLIST
def split_statements(text):
    """Module text into statements ending in ';', with comments gone"""
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return text.split(";")


def top_ports(statements, top):
    """Port names and widths of a module"""
    ports = {}
    inside = False
    for statement in statements:
        words = statement.split()
        if words and words[0] == "endmodule":
            if inside:
                break
            words = words[1:]
        if not words:
            continue
        if words[0] == "module":
            inside = words[1].split("(")[0] == top
            continue
        if inside and words[0] in ("input", "output", "inout"):
            match = re.match(r"\s*(input|output|inout)\s+(?:wire\s+)?(\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.*)", statement,
                             re.S)
            width = abs(int(match.group(3)) - int(match.group(4))) + 1 if match.group(2) else 1
            for name in match.group(5).split(","):
                ports[name.strip()] = (match.group(1), width)
    return ports


def clean_netlist(source, target):
    """Copy the netlist without instances of physical-only cells; return what was dropped"""
    dropped = {}
    kept = []
    with open(source) as handle:
        text = handle.read()
    for statement in text.split(";"):
        words = statement.split(None, 1)
        if words and PHYSICAL_CELL.match(words[0]):
            dropped[words[0]] = dropped.get(words[0], 0) + 1
            continue
        kept.append(statement)
    with open(target, "w") as handle:
        handle.write(";".join(kept))
    return dropped


def check_ports(reference, netlist, top):
    """The netlist must keep every port of the reference under its name and width"""
    with open(reference) as handle:
        golden = top_ports(split_statements(handle.read()), top)
    with open(netlist) as handle:
        candidate = top_ports(split_statements(handle.read()), top)
    problems = []
    for name, (direction, width) in sorted(golden.items()):
        if name not in candidate:
            problems.append("port %s (%s, %d bits) is missing from the netlist" % (name, direction, width))
        elif candidate[name] != (direction, width):
            problems.append("port %s is %s %d bits in the netlist, %s %d in the RTL"
                            % (name, candidate[name][0], candidate[name][1], direction, width))
    for name in sorted(set(candidate) - set(golden)):
        problems.append("port %s of the netlist is not in the RTL" % name)
    if not golden:
        problems.append("module %s has no ports in the reference" % top)
    return golden, problems


def only_module(source, target, top, rename=None, boxes=(), box_types=None):
    """Copy one module of a netlist, for a check with the modules below it as boxes. The
    module can be written under another name, and instances of variants of a box (box$N) are
    written as the box itself, each variant having been proved equal to its RTL on its own.
    Where box_types is given, each box instance takes the type that the reference gave the
    instance of that name, its box at the place's parameters."""
    with open(source) as handle:
        text = handle.read()
    match = re.search(r"^module\s+%s(?=[\s(]).*?^endmodule\b" % re.escape(top), text, flags=re.S | re.M)
    if not match:
        raise SystemExit("module %s is not in %s" % (top, source))
    module = match.group(0)
    if rename:
        module = re.sub(r"^module\s+%s" % re.escape(top), "module " + rename, module, count=1)
    if box_types is None:
        for box in boxes:
            module = re.sub(r"(?m)^(\s*)%s\$\d+(?=\s)" % re.escape(box), r"\g<1>" + box, module)
    else:
        missing = []

        def retype(match):
            if base_name(match.group(2)) not in boxes:
                return match.group(0)
            instance = instance_name(match.group(4))
            if instance not in box_types:
                missing.append(instance)
                return match.group(0)
            return match.group(1) + box_types[instance] + match.group(3) + match.group(4) + match.group(5)

        module = INSTANCE.sub(retype, module)
        if missing:
            raise SystemExit("instances of boxes without a place in the reference: %s" % " ".join(missing))
    with open(target, "w") as handle:
        handle.write(module + "\n")


# PLACES
# Units built at parameters are proved each at the parameters of its own place. These are read
# from the reference of the module around it, with the unit as a box named by its parameters,
# from the top level down.
def base_name(name):
    return VARIANT.match(name).group(1) if VARIANT.match(name) else name


def instance_name(word):
    return word.strip().lstrip("\\")


def netlist_modules(source):
    """Module bodies of a netlist by name"""
    with open(source) as handle:
        text = handle.read()
    return {match.group(1): match.group(0) for match in
            re.finditer(r"^module\s+(\S+?)\s*\(.*?^endmodule\b", text, flags=re.S | re.M)}


def kept_children(modules, name):
    """(module, instance) of the kept modules that a module of the netlist holds"""
    return [(match.group(2), instance_name(match.group(4))) for match in INSTANCE.finditer(modules[name])
            if match.group(2) in modules and match.group(2) != name]


def built_at_parameters(modules):
    return any(VARIANT.match(name) and VARIANT.match(name).group(2) for name in modules)


def box_reference(args, folder, top, params, boxes):
    """The reference of an RTL module at its parameters with boxes named by theirs: the
    parameters of each box (NAME=VALUE words) and the box of each instance"""
    os.makedirs(folder, exist_ok=True)
    words = [word for pair in params for word in ("-G", pair)]
    blackboxes = [word for box in MACROS + sorted(boxes) for word in ("--blackbox", box)]
    run(["gatesyn", "ref", "--top", top, "--boxes-by-parameters"] + blackboxes + words +
        ["-I", os.path.join(ROOT, "rtl", "include"), "-o", os.path.join(folder, "ref.v"),
         "--findings", os.path.join(folder, "ref.findings")] + rtl_sources(design=args.design) +
        [os.path.join(ROOT, "tools", "macro_ports.v")], os.path.join(folder, "ref.log"))
    box_params = {}
    box_names = set()
    with open(os.path.join(folder, "ref.v.boxes")) as handle:
        for line in handle:
            match = BOX_PARAMETERS.match(line)
            if match:
                box_params[match.group(1)] = [value.strip()[1:].replace("(", "=", 1).rstrip(")")
                                              for value in re.split(r",\s*(?=\.)", match.group(3))]
            match = re.match(r"^module\s+(\S+?)\s*\(", line)
            if match:
                box_names.add(match.group(1))
    with open(os.path.join(folder, "ref.v")) as handle:
        text = handle.read()
    box_types = {instance_name(match.group(4)): match.group(2) for match in INSTANCE.finditer(text)
                 if match.group(2) in box_names and base_name(match.group(2)) in boxes}
    return box_params, box_types


def place_parameters(args, modules, module, folder):
    """Parameters of the RTL place of a netlist module, by a walk from the top level"""
    paths = {args.design: []}
    pending = [args.design]
    while pending and module not in paths:
        name = pending.pop(0)
        for child, instance in kept_children(modules, name):
            if child not in paths:
                paths[child] = paths[name] + [(name, instance, child)]
                pending.append(child)
    if module not in paths:
        raise SystemExit("module %s is not reached from %s in the netlist" % (module, args.design))
    params = list(args.param)
    for step, (parent, instance, child) in enumerate(paths[module]):
        boxes = {base_name(name) for name, _ in kept_children(modules, parent)}
        box_params, box_types = box_reference(args, os.path.join(folder, "%d_%s" % (step, base_name(parent))),
                                              base_name(parent), params, boxes)
        if instance not in box_types:
            raise SystemExit("instance %s of %s is not in the reference of %s" % (instance, child, parent))
        params = box_params.get(box_types[instance], [])
    return params


def variants(source, top):
    """Modules of the netlist that synthesis wrote for the module top: top itself, top$N and,
    built at parameters, top__hash and top__hash$N"""
    with open(source) as handle:
        names = re.findall(r"^module\s+(%s(?:__[0-9a-f]+)?(?:\$\d+)?)(?=[\s(])" % re.escape(top), handle.read(),
                           flags=re.M)
    return sorted(set(names), key=lambda name: (len(name), name))


def prove(args, netlist, work, module, modules=None):
    """One job in the folder work: the module of the netlist against args.top of the reference.
    With the netlist's modules given, the reference is built at the parameters of the module's
    place and its boxes are named by their parameters."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "in"))
    os.chdir(work)

    # Reference at the same build parameters, macros as boxes
    kept = (UNITS if args.units_as_boxes else []) + args.box
    place = args.param
    if modules is not None and not args.golden_netlist:
        place = place_parameters(args, modules, module, os.path.join(work, "places"))
    params = [word for pair in place for word in ("-G", pair)]
    boxed = MACROS + kept
    boxes = [word for macro in boxed for word in ("--blackbox", macro)]
    if modules is not None and not args.golden_netlist:
        boxes.append("--boxes-by-parameters")
    if args.golden_netlist:
        # A netlist as the reference (a routed netlist against its synthesized one), its cells
        # read from the slow-corner Liberty files
        golden = args.golden_netlist
        cells = [word for name in CELL_LIBS for word in ("--lib", os.path.join(LIB_DIR, name))]
        run(["gatesyn", "ref", "--top", args.top] + boxes + cells + ["-o", "in/ref.v", "--findings",
            "in/ref.findings", golden, os.path.join(ROOT, "tools", "macro_ports.v")], "ref.log")
    else:
        run(["gatesyn", "ref", "--top", args.top] + boxes + params + ["-I", os.path.join(ROOT, "rtl", "include"),
            "-o", "in/ref.v", "--findings", "in/ref.findings"] + rtl_sources(design=args.design) +
            [os.path.join(ROOT, "tools", "macro_ports.v")], "ref.log")
    findings = {}
    with open("in/ref.findings") as handle:
        for line in handle:
            words = line.split(None, 1)
            if words:
                findings.setdefault(words[0], []).append(line.strip())
    if "stop" in findings:
        raise SystemExit("the reference was not written: %s" % findings["stop"][0])

    # Netlist without taps, fillers and decaps; ports as the RTL has them
    dropped = clean_netlist(netlist, "in/net.v")
    if kept or module != args.top:
        box_types = None
        if modules is not None and not args.golden_netlist:
            with open("in/ref.v") as handle:
                text = handle.read()
            box_types = {instance_name(match.group(4)): match.group(2) for match in INSTANCE.finditer(text)
                         if base_name(match.group(2)) in kept and match.group(2) not in MACROS}
        only_module("in/net.v", "in/net.v", module, rename=args.top, boxes=kept, box_types=box_types)
    golden_ports, problems = check_ports("in/ref.v", "in/net.v", args.top)
    if problems:
        for problem in problems:
            print(problem)
        raise SystemExit("the netlist's ports differ from the RTL's")
    if args.stages:
        if not os.path.isfile(os.path.join(args.stages, "ladder.txt")):
            raise SystemExit("no ladder.txt in %s" % args.stages)
        shutil.copytree(os.path.realpath(args.stages), "in/st", copy_function=os.link)

    # The macros come from their Liberty models in both designs, as pin-level boxes. A box
    # file that also defines them is refused, so it is read only where the units are boxes
    # and the macros' Liberty files are left out.
    if kept:
        libraries = [os.path.join(LIB_DIR, name) for name in CELL_LIBS]
        inputs = "  - ['in/ref.v', 'in/ref.v.boxes']\n  - ['in/net.v', 'in/ref.v.boxes']\n"
    else:
        libraries = [os.path.join(LIB_DIR, name) for name in CELL_LIBS + MACRO_LIBS]
        inputs = "  - ['in/ref.v']\n  - ['in/net.v']\n"
    with open("job.yaml", "w") as handle:
        handle.write("input_paths:\n" + inputs)
        handle.write("verilog_design1_top: '%s'\nverilog_design2_top: '%s'\n" % (args.top, args.top))
        handle.write("liberty_files: %s\n" % quoted(libraries))
        handle.write("mode: %s\n" % args.mode)
        if args.mode == "reset":
            handle.write("reset: {rst_n: 0}\nreset_cycles: 1\n")
        handle.write("golden_x: free\ncoarse_cells: true\nclock: ['clk']\n")
        if args.stages:
            handle.write("hints: ['in/st']\n")
        handle.write("report_json: report.json\nlog_file: check.log\n")
        handle.write("budget_wall_s: %d\nthreads: %d\n" % (args.wall, args.threads))

    start = time.time()
    try:
        result = subprocess.run(["eqcheck", "--config", "job.yaml"], stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, timeout=args.wall + 600)
        code, output = result.returncode, result.stdout
    except subprocess.TimeoutExpired as error:
        code, output = None, (error.stdout or b"").decode(errors="replace")
    seconds = time.time() - start
    with open("run.log", "w") as handle:
        handle.write(output)
    verdict = [line.split("Verdict:", 1)[1].strip() for line in output.splitlines() if "Verdict:" in line]

    # Summary
    counts = {}
    if os.path.isfile("report.json"):
        with open("report.json") as handle:
            try:
                counts = json.load(handle).get("counted", {})
            except ValueError:
                counts = {}
    lines = ["netlist            %s" % netlist,
             "reference          %s" % (args.golden_netlist or "RTL"),
             "module             %s%s%s" % (args.top, "" if module == args.top else " (netlist: %s)" % module,
                                            ", boxes: " + " ".join(kept) if kept else ""),
             "parameters         %s" % (" ".join(place) or "default build"),
             "mode               %s" % args.mode,
             "hints              %s" % (args.stages or "none"),
             "ports compared     %d" % len(golden_ports),
             "outputs compared   %s" % counts.get("outputs_compared", "unknown"),
             "box pins           %s" % counts.get("box_pins_compared", "unknown"),
             "cells dropped      %s" % (", ".join("%s %d" % item for item in sorted(dropped.items())) or "none"),
             "reference findings %s" % (", ".join("%s %d" % (kind, len(findings[kind]))
                                                  for kind in X_FINDINGS if kind in findings) or "none"),
             "time (s)           %.0f" % seconds,
             "exit               %s" % ("time-out" if code is None else code),
             "verdict            %s" % (verdict[-1] if verdict else "none")]
    with open("summary.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if code != 0:
        print("FAIL: equivalence not proved (exit %s after %.0f s), see %s"
              % ("time-out" if code is None else code, seconds, os.path.join(work, "check.log")))
        return 1, seconds, code
    print("PASS: the netlist is equivalent to the %s" % ("reference netlist" if args.golden_netlist else "RTL"))
    return 0, seconds, code


# MAIN
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="synthesized or routed netlist of the design")
    parser.add_argument("--design", default=TOP, help="top level of the netlist and its file list rtl/DESIGN.f")
    parser.add_argument("--name", default="default", help="folder under build/lec")
    parser.add_argument("--param", action="append", default=[], help="build parameter NAME=VALUE")
    parser.add_argument("--stages", help="stages folder of the synthesis run that made the netlist")
    parser.add_argument("--top", help="module compared, the design (the default) or a unit kept whole")
    parser.add_argument("--units-as-boxes", action="store_true",
                        help="compare only the logic around the units, which stay boxes on both sides")
    parser.add_argument("--box", action="append", default=[],
                        help="a module kept whole below --top, compared as a box on both sides (repeatable)")
    parser.add_argument("--mode", choices=["replace", "reset"], default="replace",
                        help="replace: from any power-up state; reset: both designs from rst_n low for a clock")
    parser.add_argument("--golden-netlist",
                        help="take the reference from this netlist of the same build instead of the RTL")
    parser.add_argument("--wall", type=int, default=5400, help="time budget of the check, seconds")
    parser.add_argument("--threads", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    args.top = args.top or args.design
    if args.units_as_boxes and args.design != TOP:
        raise SystemExit("--units-as-boxes names the units of %s; give the units of %s with --box" % (TOP, args.design))

    netlist = os.path.realpath(args.netlist)
    if not os.path.isfile(netlist):
        raise SystemExit("no netlist at %s" % args.netlist)
    if args.golden_netlist:
        args.golden_netlist = os.path.realpath(args.golden_netlist)
        if not os.path.isfile(args.golden_netlist):
            raise SystemExit("no netlist at %s" % args.golden_netlist)
    for name in CELL_LIBS + MACRO_LIBS:
        if not os.path.isfile(os.path.join(LIB_DIR, name)):
            raise SystemExit("library %s is missing" % os.path.join(LIB_DIR, name))

    # The checker refuses paths through symbolic links and inputs in its own folder
    work = os.path.realpath(os.path.join(ROOT, "build", "lec", args.name))
    # gatesyn hashes a kept module's name only where it builds the module at several sets of
    # parameters, so a plain name does not mean the defaults. Places are looked up in every
    # netlist with kept modules but stn_top's, whose kept modules all stand at their defaults.
    modules = None
    if not args.golden_netlist:
        modules = netlist_modules(netlist)
        if len(modules) == 1 or (args.design == TOP and not built_at_parameters(modules)):
            modules = None
    if args.golden_netlist or args.top == args.design:
        return prove(args, netlist, work, args.top, modules)[0]

    # A module kept in place can be written in variants, one for each place that came out unlike
    # (top, top$1, ..). Each variant is proved against the RTL module in a folder of its own.
    names = variants(netlist, args.top)
    if not names:
        raise SystemExit("module %s is not in %s" % (args.top, netlist))
    if names == [args.top]:
        return prove(args, netlist, work, args.top, modules)[0]
    shutil.rmtree(work, ignore_errors=True)
    results = []
    for name in names:
        folder = os.path.join(work, name.replace("$", "_v"))
        results.append((name,) + prove(args, netlist, folder, name, modules))
    lines = ["%-24s %-9s %6.0f s  exit %s" % (name, "proved" if failed == 0 else "FAILED", seconds,
                                            "time-out" if code is None else code)
             for name, failed, seconds, code in results]
    with open(os.path.join(work, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    failed = [name for name, result, _, _ in results if result != 0]
    if failed:
        print("FAIL: %d of %d variants of %s not proved" % (len(failed), len(names), args.top))
        return 1
    print("PASS: all %d variants of %s are equivalent to the RTL" % (len(names), args.top))
    return 0

if __name__ == "__main__":
    sys.exit(main())
