#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the design and run the test that should catch it."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
WORK = os.path.join(ROOT, "build", "mutants")


def read_rows(path):
    with open(path) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def read_waivers(path):
    waivers = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for row in csv.DictReader(handle, delimiter="\t"):
                waivers[row["id"]] = row["reason"]
    return waivers


def apply(row, copy):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run(row, sim):
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    # The copy is the committed tree, so work in progress elsewhere never decides a kill.
    archive = subprocess.run(["git", "-C", ROOT, "archive", "HEAD"], stdout=subprocess.PIPE, check=True)
    subprocess.run(["tar", "-x", "-C", copy], input=archive.stdout, check=True)
    if not apply(row, copy):
        return row, "line gone", ""
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--jobs", "2",
               "--list", "dv/tests/ci.txt", row["test"]]
    if sim:
        command += ["--sim", sim]
    result = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(copy, "mutant.log"), "w") as log:
        log.write(result.stdout)
    lines = result.stdout.splitlines()
    # A design that does not build is no kill, whichever step reports it.
    if any("compile failed" in line or re.search(r"simulator exit \d+: \S+:\d+: error:", line) for line in lines):
        return row, "no build", next(line for line in lines if "FAIL" in line)
    if any(line.startswith("FAIL") for line in lines):
        detail = next(line for line in lines if line.startswith("FAIL"))
        return row, "killed", detail
    if any(line.startswith("PASS") for line in lines):
        return row, "survived", ""
    return row, "no result", lines[-1] if lines else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(ROOT, "dv", "mutants", "enabled_units.txt"),
                        help="file naming the units whose mutants run")
    parser.add_argument("--sim", default=None, help="simulator recipe (the runner's default when left out)")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    with open(args.units) as handle:
        units = {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}
    rows = [row for row in read_rows(args.table) if row["unit"] in units]
    waivers = read_waivers(os.path.join(ROOT, "dv", "mutants", "waivers.tsv"))
    os.makedirs(WORK, exist_ok=True)

    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, detail in pool.map(lambda r: run(r, args.sim), rows):
            ok = outcome == "killed" or (outcome == "survived" and row["id"] in waivers)
            label = "PASS" if ok else "FAIL"
            note = "waived: " + waivers[row["id"]] if outcome == "survived" and row["id"] in waivers else detail
            print("%-4s %-4s %-8s %-22s %s:%s %s" % (label, row["id"], outcome, row["test"], row["file"],
                                                     row["line"], note), flush=True)
            killed += ok
            failed += not ok
    print("%d passed, %d failed" % (killed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
