#!/usr/bin/env python3
import argparse
import collections
import glob
import importlib.util
import json
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
WORK = os.path.join(ROOT, "build", "cov")
OUT = os.path.join(ROOT, "build", "coverage")
LIMIT = 90.0
RUNTIME_CACHE = os.path.join(HERE, "runtime_cache.sh")
DECISIONS = ("if", "else", "elsif", "case")

# Every block is measured over the files its own file list alone names. A file that two or
# more lists name is measured once, in the common group, over every test that builds it, so
# lines that only one block reaches (the ingress's pairing controls) count.
BLOCKS = (("stn_top", "rtl/stn_top.f", None),
          ("demosaic", "rtl/stn_dm_top.f", "dv/checkers/stn_dm_"),
          ("hdr", "rtl/stn_hdr_top.f", "dv/checkers/stn_hdr_"),
          ("ltm", "rtl/stn_ltm_top.f", "dv/checkers/stn_ltm_"))
COMMON = "common"
FALLBACK = ((re.compile(r"rtl/(stn_dm_top\.v|units/stn_dm_\w+\.v)$"), "demosaic"),
            (re.compile(r"rtl/(stn_hdr_top\.v|units/stn_hdr_\w+\.v)$"), "hdr"),
            (re.compile(r"rtl/(stn_ltm_top\.v|units/stn_ltm_\w+\.v|common/stn_ltm_\w+\.v)$"), "ltm"))


def read_file_list(path):
    files = set()
    with open(path) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line and not line.startswith(("+", "-")):
                files.add(os.path.normpath(line))
    return files


def file_lists(tree):
    """The file list of every block in the tree, by block name"""
    return {block: read_file_list(os.path.join(tree, path))
            for block, path, _ in BLOCKS if os.path.isfile(os.path.join(tree, path))}


def group_of(name, lists):
    owners = [block for block, files in lists.items() if name in files]
    if len(owners) == 1:
        return owners[0]
    if owners:
        return COMMON
    for pattern, block in FALLBACK:
        if pattern.search(name):
            return block
    return COMMON


# TEST RUNS
def export_tree(revision):
    """A commit exported to build/cov/src, so edits made during the run are not mixed in"""
    tree = os.path.join(WORK, "src")
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    archive = subprocess.run(["git", "archive", revision], cwd=ROOT, stdout=subprocess.PIPE, check=True)
    subprocess.run(["tar", "-x", "-C", tree], input=archive.stdout, check=True)
    return tree


def run_tests(tree, args):
    spec = importlib.util.spec_from_file_location("run_tests", os.path.join(tree, "dv", "run_tests.py"))
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    with open(os.path.join(HERE, "verilator_cov.json")) as handle:
        recipe = json.load(handle)
    dat_dir = os.path.join(WORK, "dat")
    if not args.add:
        shutil.rmtree(dat_dir, ignore_errors=True)
    os.makedirs(dat_dir, exist_ok=True)
    results = {}
    plain_compile = runner.compile_build
    plain_run = runner.run_test
    plain_report = runner.report

    # A case runs for minutes, and -O1 runs it about six times as fast as -O0. A unit bench
    # runs for seconds, so its build stays at -O0, which compiles fastest. The level of the
    # C++ compile changes no count in the coverage files.
    def compile_build(sim, shared, jobs, tests):
        level = "-O1" if tests[0].kind == "case" else "-O0"
        words = [word.replace("{opt_fast}", level).replace("{runtime_cache}", RUNTIME_CACHE)
                 for word in shared["compile"]]
        return plain_compile(sim, dict(shared, compile=words), jobs, tests)

    # The runner loads recipes from its own folder only and gives every run the same
    # coverage file, so both are patched here. Failed runs count for nothing.
    def run_test(sim, shared, test):
        path = os.path.join(dat_dir, re.sub(r"\W", "_", test.name) + ".dat")
        test = plain_run(sim, dict(shared, run=shared["run"] + ["+verilator+coverage+file+" + path]), test)
        if test.status != "PASS" and os.path.exists(path):
            os.remove(path)
        return test

    def report(test):
        results[test.name] = test.status == "PASS"
        plain_report(test)

    os.environ["CCACHE_DIR"] = os.path.join(WORK, "ccache")
    runner.SIMS = os.path.join(WORK, "sim")
    runner.load_recipe = lambda name: recipe
    runner.compile_build = compile_build
    runner.run_test = run_test
    runner.report = report
    sys.argv = ["run_tests.py", "--sim", "verilator_cov", "--list", os.path.abspath(args.list),
                "--jobs", str(args.jobs), "--cases", os.path.join(WORK, "cases")] + args.patterns
    if args.inputs:
        sys.argv += ["--inputs", os.path.abspath(args.inputs)]
    runner.main()
    return results, sorted(glob.glob(os.path.join(dat_dir, "*.dat")))


# COVERAGE DATA
def read_points(path):
    """Counts per point, summed over instances, builds and tests"""
    points = collections.Counter()
    lines = {}
    covers = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.strip())
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            # Cover properties and covergroup bins of the checkers, each of which must be hit
            if fields.get("t") in ("user", "covergroup"):
                label = fields.get("o") or fields.get("h", "")
                covers["%s:%s %s" % (fields["f"], fields["l"], label)] += int(match.group(2))
            if not fields.get("f", "").startswith("rtl/"):
                continue
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            points[key] += int(match.group(2))
            lines[key] = span(fields.get("S", ""))
    return points, lines, covers


def span(text):
    numbers = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_exclusions(path, tree):
    """The quoted text places an entry, so it follows edits that move lines. The matching
    line nearest the given one wins, and an entry whose text is gone is stale (count -1)."""
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            match = re.match(r'(\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+\S', text)
            if not match:
                raise SystemExit('%s:%d: an exclusion needs file:line, "text" and a reason' % (path, number))
            name, first = match.group(1), int(match.group(2))
            last = int(match.group(3) or first)
            with open(os.path.join(tree, name)) as source:
                found = [n for n, line in enumerate(source, 1) if line.strip() == match.group(4).strip()]
            if not found:
                exclusions.append([name, first, last, -1])
                continue
            line = min(found, key=lambda n: abs(n - first))
            exclusions.append([name, line, line + last - first, 0])
    return exclusions


def excluded(exclusions, name, line):
    for entry in exclusions:
        if entry[3] >= 0 and entry[0] == name and entry[1] <= line <= entry[2]:
            entry[3] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else "%d-%d" % (a, b) for a, b in spans)


def summarize(points, lines, exclusions):
    files = collections.defaultdict(lambda: {"lines": {}, "branches": {}})
    for key, count in points.items():
        name, line, column, kind, comment = key
        if (kind == "branch" or comment in DECISIONS) and not excluded(exclusions, name, line):
            files[name]["branches"][(line, column, comment)] = count > 0
        for number in lines[key]:
            if not excluded(exclusions, name, number):
                hit = files[name]["lines"].get(number, False)
                files[name]["lines"][number] = hit or count > 0
    return files


# REPORT
def figures_of(files, names):
    totals = [0, 0, 0, 0]
    for name in names:
        line_map, branch_map = files[name]["lines"], files[name]["branches"]
        figures = [sum(line_map.values()), len(line_map), sum(branch_map.values()), len(branch_map)]
        totals = [a + b for a, b in zip(totals, figures)]
    return totals


def group_order(lists):
    return [block for block, _, _ in BLOCKS if block in lists] + [COMMON]


def write_summary(files, covers, exclusions, results, label, lists):
    members = collections.defaultdict(list)
    for name in sorted(files):
        members[group_of(name, lists)].append(name)
    order = group_order(lists) + sorted(set(members) - set(group_order(lists)))
    groups = {group: figures_of(files, members[group]) for group in order}
    form = "%-34s %13s %7s %13s %7s"

    def row(name, figures):
        lh, lt, bh, bt = figures
        return form % (name, "%d/%d" % (lh, lt), "%.1f%%" % percent(lh, lt),
                       "%d/%d" % (bh, bt), "%.1f%%" % percent(bh, bt))

    out = ["Line and branch coverage of rtl/ (%s, %d test runs)" % (label, len(results)),
           "Branches are the outcomes of every if, case item and ?: operator.",
           "Counts are summed over instances, builds and tests.",
           "A block's group holds the files that only its own file list names. The common group",
           "holds the files that two or more lists name, each measured over every test that builds it.",
           ""]
    out.append(form % ("file", "lines", "", "branches", ""))
    for group in order:
        out += ["", "[%s]" % group] + [row(name, figures_of(files, [name])) for name in members[group]]
        out.append(row("total " + group, groups[group]))
    out += ["", row("total", figures_of(files, sorted(files)))]

    # Shared files counted once per list that names them, for comparison with earlier releases
    out += ["", "Per file list, own and shared files (not judged)"]
    for block, path, _ in BLOCKS:
        if block in lists:
            out.append(row(path, figures_of(files, sorted(lists[block] & set(files)))))

    out += ["", "Exclusions applied (file:lines, points and lines removed, stale when its text is gone)"]
    out += ["  %s:%d-%d  %s" % (name, first, last, count if count >= 0 else "stale")
            for name, first, last, count in exclusions] or ["  none"]
    out += ["", "Branches never taken (file:line:column kind)"]
    for name in sorted(files):
        for (line, column, comment), hit in sorted(files[name]["branches"].items()):
            if not hit:
                out.append("  %s:%d:%d %s" % (name, line, column, comment))
    out += ["", "Lines never run"]
    for name in sorted(files):
        missed = [n for n, hit in files[name]["lines"].items() if not hit]
        if missed:
            out.append("  %s: %s" % (name, ranges(missed)))
    out += ["", "Cover properties hit, per checker file"]
    per_file = collections.Counter()
    for name, count in covers.items():
        per_file[name.split(":", 1)[0]] += 1 if count else 0
    out += ["  %s: %d of %d" % (name, per_file[name],
                                sum(1 for c in covers if c.split(":", 1)[0] == name))
            for name in sorted(per_file)] or ["  none"]
    out += ["", "Cover properties never hit (each one fails the run)"]
    out += ["  " + name for name, count in sorted(covers.items()) if not count] or ["  none"]
    out += ["", "Failed test runs"]
    out += ["  " + name for name, passed in sorted(results.items()) if not passed] or ["  none"]
    os.makedirs(OUT, exist_ok=True)
    with open(os.path.join(OUT, "summary.txt"), "w") as handle:
        handle.write("\n".join(out) + "\n")
    return groups


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL with Verilator")
    parser.add_argument("patterns", nargs="*", help="run only tests whose name matches")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "ci.txt"), help="test list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="parallel runs")
    parser.add_argument("--commit", help="measure this commit instead of the working tree")
    parser.add_argument("--add", action="store_true",
                        help="keep the results of the last run and add this one's (same tree or commit)")
    parser.add_argument("--report-only", action="store_true", help="merge the .dat files of the last run")
    parser.add_argument("--inputs", help="case folders of the working tree built by run_tests.py --prepare-only")
    args = parser.parse_args()
    if args.inputs and args.commit:
        raise SystemExit("--inputs holds the cases of the working tree, not of --commit")

    results_path = os.path.join(WORK, "results.json")
    saved = {"results": {}, "label": None}
    if (args.report_only or args.add) and os.path.isfile(results_path):
        with open(results_path) as handle:
            saved = json.load(handle)
    if args.report_only:
        results, label = saved["results"], saved["label"] or "no run"
        tree = os.path.join(WORK, "src") if label.startswith("commit") else ROOT
        dat_files = sorted(glob.glob(os.path.join(WORK, "dat", "*.dat")))
    else:
        tree, label = ROOT, "working tree"
        if args.commit:
            revision = subprocess.run(["git", "rev-parse", "--short", args.commit], cwd=ROOT,
                                      stdout=subprocess.PIPE, text=True, check=True).stdout.strip()
            label = "commit " + revision
            if args.add and saved["label"] == label:
                tree = os.path.join(WORK, "src")
            else:
                tree = export_tree(revision)
        if args.add and saved["label"] not in (None, label):
            raise SystemExit("--add measures %s, the last run measured %s" % (label, saved["label"]))
        results, dat_files = run_tests(tree, args)
        results = dict(saved["results"], **results) if args.add else results
        with open(results_path, "w") as handle:
            json.dump({"results": results, "label": label}, handle)

    # merge, annotate and count
    merged = os.path.join(OUT, "merged.dat")
    os.makedirs(OUT, exist_ok=True)
    if dat_files:
        subprocess.run(["verilator_coverage", "--write", merged] + dat_files, cwd=tree, check=True)
        shutil.rmtree(os.path.join(OUT, "annotated"), ignore_errors=True)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(OUT, "annotated"),
                        "--annotate-min", "1", merged], cwd=tree, stdout=subprocess.DEVNULL, check=True)
        points, lines, covers = read_points(merged)
    else:
        points, lines, covers = {}, {}, {}
    lists = file_lists(tree)
    exclusions = read_exclusions(os.path.join(HERE, "exclusions.txt"), tree)
    files = summarize(points, lines, exclusions)
    groups = write_summary(files, covers, exclusions, results, label, lists)

    # Every block whose file list is in the tree is judged, so a list without its tests fails
    checks = list(results.values()) + [all(entry[3] >= 0 for entry in exclusions),
                                       bool(covers) and all(covers.values())]
    for block, _, prefix in BLOCKS:
        if block in lists and prefix:
            checks.append(any(name.startswith(prefix) for name in covers))
            if not checks[-1]:
                print("no cover property of the %s checkers (%s*) was counted" % (block, prefix))
    for group in group_order(lists):
        lh, lt, bh, bt = groups.get(group, [0, 0, 0, 0])
        checks += [lt > 0 and percent(lh, lt) >= LIMIT, bt > 0 and percent(bh, bt) >= LIMIT]
        if not lt:
            print("%s: no file of this group was built by the tests run" % group)
            continue
        print("%s: line coverage %.1f%% (%d/%d), branch coverage %.1f%% (%d/%d)"
              % (group, percent(lh, lt), lh, lt, percent(bh, bt), bh, bt))
    print("summary in %s" % os.path.relpath(os.path.join(OUT, "summary.txt")))
    print("%d passed, %d failed" % (checks.count(True), checks.count(False)))
    return 0 if all(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
