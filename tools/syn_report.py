"""Summarize a synthesis run: worst slack, worst paths, cells and macros."""
import re
import sys
from pathlib import Path

FIELDS = ("cells", "registers", "area", "worst slack", "total negative slack")


def read_results(folder):
    values = {}
    for line in (folder / "results.rpt").read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^([a-z ]+?)\s+(-?[0-9.]+)", line)
        if match and match.group(1) in FIELDS:
            values[match.group(1)] = float(match.group(2))
    missing = [name for name in FIELDS if name not in values]
    if missing:
        sys.exit(f"results.rpt has no {', '.join(missing)}")
    return values


def read_macros(folder):
    # With kept modules the report lists every module and then the whole design, so only the
    # last section is counted
    lines = (folder / "cells.rpt").read_text().splitlines()
    if "=== design hierarchy ===" in lines:
        lines = lines[lines.index("=== design hierarchy ==="):]
    count = 0
    found_total = False
    for line in lines:
        match = re.match(r"^\s*(\d+)\s+[0-9.]+\s+(\S+)$", line)
        if match and match.group(2).startswith("fakeram"):
            count += int(match.group(1))
        if "Chip area" in line:
            found_total = True
    if not found_total:
        sys.exit("cells.rpt has no area total")
    return count


def read_paths(folder):
    paths = [line for line in (folder / "paths_end.rpt").read_text().splitlines()
             if line.startswith("Endpoint")]
    if not paths:
        sys.exit("paths_end.rpt lists no endpoint")
    return paths


def read_estimate(folder):
    for line in (folder / "synth.log").read_text().splitlines():
        match = re.search(r"\[FLOW-040\].*?the clock of (\d+) ps is (.*?), by an estimate of the layout", line)
        if match:
            return match.group(2)
    sys.exit("synth.log has no layout estimate (FLOW-040)")


def unit_slacks(paths):
    worst = {}
    for line in paths:
        match = re.match(r"Endpoint (\S+), slack (-?[0-9.]+)", line)
        if not match:
            sys.exit("unparsed endpoint line: " + line)
        unit = re.split(r"[./]", match.group(1))[0] if match.group(1).startswith("u_") else "top"
        worst[unit] = min(worst.get(unit, float("inf")), float(match.group(2)))
    return worst


def main():
    folder = Path(sys.argv[1])
    results = read_results(folder)
    macros = read_macros(folder)
    paths = read_paths(folder)
    estimate = read_estimate(folder)
    lines = [
        f"worst slack (ps)          {results['worst slack']:.0f} (ideal clock, fan-out wires, before repair)",
        f"layout estimate           {estimate}",
        f"total negative slack (ps) {results['total negative slack']:.0f}",
        f"cells                     {results['cells']:.0f}",
        f"registers                 {results['registers']:.0f}",
        f"area (um2)                {results['area']:.0f}",
        f"macros                    {macros}",
        "worst endpoints:",
    ] + ["  " + line for line in paths[:10]] + ["worst slack by unit (ps), of the listed endpoints:"] + [
        f"  {unit:<12} {slack:.0f}" for unit, slack in sorted(unit_slacks(paths).items(), key=lambda item: item[1])]
    summary = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(summary)
    print(summary, end="")
    if results["worst slack"] < 0:
        print("timing: MISSED at 333 MHz")
        sys.exit(1)
    print("timing: MET at 333 MHz")


if __name__ == "__main__":
    main()
