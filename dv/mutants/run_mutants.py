#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the design and run the test that should catch it."""
import argparse
import csv
import functools
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
WORK = os.path.join(ROOT, "build", "mutants")
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import JobSlots, schedule  # noqa: E402
RESULT_LINE = re.compile(r"^(PASS|FAIL|KNOWN FAIL)\s+(\S+)\s+[\d.]+ s(?:: (.*))?$")


# TABLES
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


def read_equivalent(path):
    proofs = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for row in csv.DictReader(handle, delimiter="\t"):
                proofs[row["id"]] = (row["proof"], row["result"])
    return proofs


# COPIES
def make_copy(name):
    copy = os.path.join(WORK, name)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    # The copy is the committed tree, so work in progress elsewhere never decides a kill.
    archive = subprocess.run(["git", "-C", ROOT, "archive", "HEAD"], stdout=subprocess.PIPE, check=True)
    subprocess.run(["tar", "-x", "-C", copy], input=archive.stdout, check=True)
    return copy


NEAR_LINES = 20


def fold(text):
    return "".join(text.split())


def apply(row, copy):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    # White space is ignored, so a reformatted line still matches its row.
    old = fold(row["old"])
    if not (0 <= number < len(lines) and fold(lines[number]) == old):
        # A line that moved is the nearest copy of its text, within a few lines.
        matches = [i for i, text in enumerate(lines) if fold(text) == old and abs(i - number) <= NEAR_LINES]
        if not matches:
            return False
        number = min(matches, key=lambda i: abs(i - number))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


# RUNS
def classify(detail):
    """A build error and a wall-clock time-out are no kill; the cycle watchdog is one"""
    if "compile failed" in detail or re.search(r"simulator exit \d+: \S+:\d+: error:", detail):
        return "no build"
    if "simulation ran past" in detail or "case preparation failed" in detail:
        return "no result"
    return "killed"


def run_list(copy, patterns, sim, jobs, inputs):
    """Run the CI list (or the tests matching patterns) in a copy; return the log and each test's outcome"""
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--jobs", str(jobs),
               "--list", "dv/tests/ci.txt"] + patterns
    if sim:
        command += ["--sim", sim]
    if inputs:
        command += ["--inputs", inputs]
    result = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    outcomes = {}
    for line in result.stdout.splitlines():
        match = RESULT_LINE.match(line)
        if match:
            label, name, detail = match.group(1), match.group(2), match.group(3) or ""
            outcomes[name] = ("passed", "") if label == "PASS" else (classify(detail), line)
    return result.stdout, outcomes


def run(row, sim, jobs, inputs):
    copy = make_copy(row["id"])
    if not apply(row, copy):
        return row, "line gone", ""
    log, outcomes = run_list(copy, [row["test"]], sim, jobs, inputs)
    with open(os.path.join(copy, "mutant.log"), "w") as handle:
        handle.write(log)
    for outcome in ("no build", "killed", "no result"):
        found = [line for kind, line in outcomes.values() if kind == outcome]
        if found:
            return row, outcome, found[0]
    if outcomes:
        return row, "survived", ""
    lines = log.splitlines()
    return row, "no result", lines[-1] if lines else ""


def sweep(rows, patterns, sim, jobs, inputs):
    """Run every mutant against the whole list and name each test that kills it"""
    base = make_copy("sweep_base")
    _, reference = run_list(base, patterns, sim, jobs, inputs)
    if not reference:
        print("no test selected")
        print("0 passed, %d failed" % len(rows))
        return 1
    broken = sorted(name for name, (kind, _) in reference.items() if kind != "passed")
    for name in broken:
        print("base %-30s fails without a mutant and is left out: %s" % (name, reference[name][1]), flush=True)
    failed = 0
    for row in rows:
        copy = make_copy("sweep_" + row["id"])
        if not apply(row, copy):
            print("%-4s line gone" % row["id"], flush=True)
            failed += 1
            continue
        log, outcomes = run_list(copy, patterns, sim, jobs, inputs)
        with open(os.path.join(copy, "mutant.log"), "w") as handle:
            handle.write(log)
        killers = sorted(name for name, (kind, _) in outcomes.items()
                         if kind == "killed" and name not in broken)
        other = sorted("%s (%s)" % (name, kind) for name, (kind, _) in outcomes.items()
                       if kind in ("no build", "no result"))
        if killers:
            print("%-4s killed by %d of %d: %s" % (row["id"], len(killers), len(outcomes), " ".join(killers)),
                  flush=True)
        else:
            failed += 1
            print("%-4s survived %d tests%s" % (row["id"], len(outcomes),
                                                 (", not run: " + " ".join(other)) if other else ""), flush=True)
        for name in killers:
            print("     %s" % outcomes[name][1], flush=True)
    print("%d passed, %d failed" % (len(rows) - failed, failed))
    return 1 if failed else 0


def committed_inputs(folder):
    """Prepared case folders come from the working tree and the copies from HEAD, so they are
    used only while dv/ has no change against HEAD"""
    if not folder:
        return None
    changes = subprocess.run(["git", "-C", ROOT, "status", "--porcelain", "--", "dv"],
                             stdout=subprocess.PIPE, text=True, check=True).stdout
    if changes.strip():
        print("dv/ differs from HEAD, so each copy prepares its own case folders", flush=True)
        return None
    return os.path.abspath(folder)


# MAIN
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="only these rows (all enabled rows when left out)")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(HERE, "enabled_units.txt"),
                        help="file naming the units whose mutants run")
    parser.add_argument("--sim", default=None, help="simulator recipe (the runner's default when left out)")
    parser.add_argument("--jobs", type=int, default=None,
                        help="rows run at once, or with --sweep, tests run at once (half the cores, or "
                             "every core when make's jobserver sets the pace)")
    parser.add_argument("--sweep", action="store_true",
                        help="run each mutant against the whole CI list and name every test that kills it")
    parser.add_argument("--tests", action="append", default=[], metavar="PATTERN",
                        help="with --sweep, only the tests matching this pattern (repeatable)")
    parser.add_argument("--inputs", help="case folders built by run_tests.py --prepare-only, copied into each "
                             "copy instead of being built there")
    args = parser.parse_args()

    with open(args.units) as handle:
        units = {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}
    rows = [row for row in read_rows(args.table) if row["unit"] in units]
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            raise SystemExit("not in the table or not enabled: %s" % " ".join(sorted(unknown)))
        rows = [row for row in rows if row["id"] in args.ids]
    os.makedirs(WORK, exist_ok=True)
    slots = JobSlots()
    jobs = args.jobs or max(1, (os.cpu_count() or 2) // (1 if slots.fifo is not None else 2))
    inputs = committed_inputs(args.inputs)
    if args.sweep:
        return sweep(rows, args.tests, args.sim, jobs, inputs)

    waivers = read_waivers(os.path.join(HERE, "waivers.tsv"))
    if len(waivers) > 2 or not all(reason.strip() for reason in waivers.values()):
        raise SystemExit("waivers.tsv: at most two rows, each with a reason")
    proofs = read_equivalent(os.path.join(HERE, "equivalent.tsv"))
    verdicts = []
    ended = {}

    # Rows run as slots come free and are printed in table order
    def finished(result):
        ended[result[0]["id"]] = result
        while len(verdicts) < len(rows) and rows[len(verdicts)]["id"] in ended:
            verdicts.append(judge(*ended.pop(rows[len(verdicts)]["id"]), proofs, waivers))

    steps = [(0, functools.partial(run, row, args.sim, 2, inputs)) for row in rows]
    schedule(jobs, slots, steps, finished)
    passed = verdicts.count(True)
    print("%d passed, %d failed" % (passed, len(verdicts) - passed))
    return 0 if all(verdicts) else 1


def judge(row, outcome, detail, proofs, waivers):
    note = detail
    ok = outcome == "killed"
    if outcome == "survived" and row["id"] in proofs:
        script, result = proofs[row["id"]]
        # The proof is not rerun here, but its script has to be there to rerun.
        ok = os.path.isfile(os.path.join(ROOT, script))
        outcome = "equivalent"
        note = "%s: %s" % (script, result) if ok else "proof script %s is missing" % script
    elif outcome == "survived" and row["id"] in waivers:
        ok = True
        outcome = "waived"
        note = waivers[row["id"]]
    label = "PASS" if ok else "FAIL"
    print("%-4s %-4s %-10s %-22s %s:%s %s" % (label, row["id"], outcome, row["test"], row["file"],
                                              row["line"], note), flush=True)
    return ok


if __name__ == "__main__":
    sys.exit(main())
