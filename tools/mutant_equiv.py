#!/usr/bin/env python3
"""Prove a row of the mutant table equivalent to the design: gatesyn writes the original unit
as the reference and synthesizes the mutated copy, and eqcheck compares both from reset."""
import argparse
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eq_common import CELL_LIBS, LIB_DIR, MACRO_LIBS, MACROS, ROOT, quoted, rtl_sources, run  # noqa: E402

sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
import run_mutants  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of dv/mutants/mutants.tsv")
    parser.add_argument("--top", required=True, help="module compared, the unit or a wrapper around it")
    parser.add_argument("--extra", action="append", default=[], help="further source, such as a wrapper")
    parser.add_argument("--wall", type=int, default=1800, help="time budget of the check, seconds")
    args = parser.parse_args()

    rows = {row["id"]: row for row in run_mutants.read_rows(os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))}
    row = rows[args.id]
    work = os.path.join(ROOT, "build", "mutants", "equiv", args.id)
    shutil.rmtree(work, ignore_errors=True)

    # Golden and candidate trees, the candidate with the mutant applied
    sources = rtl_sources(absolute=False) + args.extra
    for side in ("golden", "candidate"):
        for path in sources:
            os.makedirs(os.path.dirname(os.path.join(work, "in", side, path)), exist_ok=True)
            shutil.copy(os.path.join(ROOT, path), os.path.join(work, "in", side, path))
    if not run_mutants.apply(row, os.path.join(work, "in", "candidate")):
        raise SystemExit("%s: line gone" % args.id)

    include = ["-I", os.path.join(ROOT, "rtl", "include")]
    boxes = [word for macro in MACROS for word in ("--blackbox", macro)]
    golden = [os.path.join("in", "golden", path) for path in sources]
    candidate = [os.path.join("in", "candidate", path) for path in sources]
    os.chdir(work)

    # The original as word-level reference, the mutant synthesized with the macros as boxes
    run(["gatesyn", "ref", "--top", args.top] + boxes + include + ["-o", "in/ref.v", "--findings", "in/ref.findings"] +
        golden + [os.path.join(ROOT, "tools", "macro_ports.v")], "ref.log")
    libs = [os.path.join(LIB_DIR, name) for name in CELL_LIBS + MACRO_LIBS]
    run(["gatesyn", "--top", args.top, "--same-polarity", "--stages", "in/st", "-o", "in/net.v"] +
        [word for lib in libs for word in ("--lib", lib)] + include + candidate, "synth.log")

    # Both designs from a reset of one clock; registers may differ in number and value
    with open("job.yaml", "w") as handle:
        # The macros come from their Liberty models in both designs, so the stages can be read as hints
        handle.write("input_paths:\n  - ['in/ref.v']\n  - ['in/net.v']\n")
        handle.write("verilog_design1_top: '%s'\nverilog_design2_top: '%s'\n" % (args.top, args.top))
        handle.write("liberty_files: %s\n" % quoted(libs))
        handle.write("mode: reset\nreset: {rst_n: 0}\nreset_cycles: 1\ngolden_x: free\ncoarse_cells: true\n")
        handle.write("clock: ['clk']\nhints: ['in/st']\nreport_json: report.json\nlog_file: check.log\n")
        handle.write("budget_wall_s: %d\n" % args.wall)
    result = subprocess.run(["eqcheck", "--config", "job.yaml"], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    verdict = [line for line in result.stdout.splitlines() if "Verdict:" in line]
    print("%s %s: %s" % (args.id, args.top, verdict[-1].split("Verdict:", 1)[1].strip() if verdict else
                         "no verdict, exit %d" % result.returncode))
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
