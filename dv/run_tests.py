#!/usr/bin/env python3
import argparse
import concurrent.futures
import contextlib
import fcntl
import fnmatch
import functools
import glob
import hashlib
import heapq
import itertools
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from select import select as wait_readable

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build")
CASES = os.path.join(BUILD, "cases")
INPUTS = None
SIMS = os.path.join(BUILD, "sim")

PARAMETERS = ["PIXELS_PER_CLOCK", "MAX_WIDTH", "MAX_HEIGHT", "SEARCH_RANGE", "MAX_READS", "ADDR_WIDTH"]
SHORT = {"PIXELS_PER_CLOCK": "p", "MAX_WIDTH": "w", "MAX_HEIGHT": "h", "SEARCH_RANGE": "r",
         "MAX_READS": "m", "ADDR_WIDTH": "a"}
DEFAULT_BUILD = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096, "MAX_HEIGHT": 4096, "SEARCH_RANGE": 2,
                 "MAX_READS": 8, "ADDR_WIDTH": 32}

RTL_LIST = "rtl/stn_top.f"
TB_LIST = "dv/tb/tb.f"

# Demosaic cases are named dm_*, with their own build, bench and model
DM_PREFIX = "dm_"
DM_PARAMETERS = ["PIXELS_PER_CLOCK", "MAX_WIDTH", "MAX_HEIGHT"]
DM_DEFAULT_BUILD = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096, "MAX_HEIGHT": 4096}
DM_RTL_LIST = "rtl/stn_dm_top.f"
DM_TB_LIST = "dv/tb/tb_dm.f"
DM_GENERATORS = ["dv/model/dm_gen_case.py", "dv/model/dm_scenario.py"]
DM_TARGETS = "dv/model/dm_targets.py"

# HDR merge cases are named hdr_*, with their own build, bench and case builder
HDR_PREFIX = "hdr_"
HDR_PARAMETERS = ["PIXELS_PER_CLOCK", "MAX_WIDTH"]
HDR_DEFAULT_BUILD = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096}
HDR_RTL_LIST = "rtl/stn_hdr_top.f"
HDR_TB_LIST = "dv/tb/tb_hdr.f"
HDR_GENERATOR = "dv/model/hdr_scenario.py"
HDR_TARGETS = "dv/model/hdr_targets.py"

# Local tone mapper cases are named ltm_*, with their own build, bench and case builder
LTM_PREFIX = "ltm_"
LTM_PARAMETERS = ["PIXELS_PER_CLOCK", "MAX_WIDTH", "MAX_HEIGHT"]
LTM_DEFAULT_BUILD = {"PIXELS_PER_CLOCK": 4, "MAX_WIDTH": 4096, "MAX_HEIGHT": 4096}
LTM_RTL_LIST = "rtl/stn_ltm_top.f"
LTM_TB_LIST = "dv/tb/tb_ltm.f"
LTM_GENERATOR = "dv/model/ltm_scenario.py"
LTM_TARGETS = "dv/model/ltm_targets.py"
SEED = 1
RUN_TIMEOUT = 3600
COMPILE_TIMEOUT = 3600
ERROR_LINE = re.compile(r"^\s*(%Error|ERROR|Error|%Fatal|FATAL|Fatal)\b|Assertion failed")
SUMMARY_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed")

# Verilator is the open simulator and the fallback. Other simulators are described by a
# recipe in tools/sim/<name>.json with the same keys.
VERILATOR = {
    "compile": ["verilator", "--binary", "--assert", "--timing", "--x-initial", "unique",
                "-j", "{jobs}", "-Mdir", "{build_dir}", "--top-module", "{top}", "-o", "sim",
                "{params}", "{files}"],
    "run": ["{build_dir}/sim", "+verilator+seed+{seed}", "+verilator+rand+reset+2", "{plusargs}"],
    "param": "-G{name}={value}",
    "plusarg": "+{name}={value}",
}


# SIMULATOR RECIPES
def recipe_folder():
    return os.path.join(ROOT, "tools", "sim")


def load_recipe(name):
    path = os.path.join(recipe_folder(), name + ".json")
    if os.path.isfile(path):
        with open(path) as handle:
            return json.load(handle)
    if name == "verilator":
        return VERILATOR
    raise SystemExit("no recipe for the simulator %s" % name)


def default_simulator():
    if os.environ.get("SIM"):
        return os.environ["SIM"]
    for path in sorted(glob.glob(os.path.join(recipe_folder(), "*.json"))):
        with open(path) as handle:
            if json.load(handle).get("default"):
                return os.path.splitext(os.path.basename(path))[0]
    return "verilator"


def expand(template, values):
    """Fill a command template; list values replace a whole word"""
    command = []
    for word in template:
        if word.startswith("{") and word.endswith("}") and isinstance(values.get(word[1:-1]), list):
            command.extend(values[word[1:-1]])
        else:
            command.append(word.format(**{k: v for k, v in values.items() if not isinstance(v, list)}))
    return command


# TESTS
class Test:
    def __init__(self, name, kind, scenario=None, unit=None, index=0, seed=None):
        self.name = name
        self.seed = seed
        self.kind = kind  # "case" or "unit"
        self.scenario = scenario
        self.unit = unit
        self.index = index
        self.case_dir = os.path.join(CASES, name.replace("/", "_").replace(":", "_"))
        self.config = {}
        self.top = "tb_top"
        self.dut = "stn_top"
        self.files = []
        self.params = {}
        self.plusargs = {}
        self.pre = []
        self.build = None
        self.status = None
        self.detail = ""
        self.seconds = 0.0
        self.known = False
        self.build_dir = None
        self.block = "dm" if kind == "case" and is_demosaic(name) else "top"
        if self.block == "dm":
            self.top = "tb_dm_top"
            self.dut = "stn_dm_top"
        if kind == "case" and is_hdr(name):
            self.block = "hdr"
            self.top = "tb_hdr_top"
            self.dut = "stn_hdr_top"
        if kind == "case" and is_ltm(name):
            self.block = "ltm"
            self.top = "tb_ltm_top"
            self.dut = "stn_ltm_top"


def is_demosaic(name):
    return os.path.basename(name).startswith(DM_PREFIX)


def is_hdr(name):
    return os.path.basename(name).startswith(HDR_PREFIX)


def is_ltm(name):
    return os.path.basename(name).startswith(LTM_PREFIX)


def dm_generator():
    for path in DM_GENERATORS:
        if os.path.isfile(os.path.join(ROOT, path)):
            return path
    return DM_GENERATORS[0]


def read_list(path):
    names = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                names.append(line.split()[0])
    return names


def read_entries(path):
    """Names with their options: "seed=N" runs the case at that seed instead of --seed"""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            seed = None
            for word in words[1:]:
                key, _, value = word.partition("=")
                if key != "seed" or not value.isdigit():
                    raise SystemExit("%s:%d: unknown option %s" % (path, number, word))
                seed = int(value)
            entries.append((words[0], seed))
    return entries


def unit_tests(entry):
    """unit/<name> gives one test per build of the unit, unit/<name>:<i> one of them"""
    unit, _, index = entry[len("unit/"):].partition(":")
    path = os.path.join(ROOT, "dv", "unit", unit, "unit.json")
    if not os.path.isfile(path):
        test = Test(entry, "unit", unit=unit)
        test.status = "FAIL"
        test.detail = "dv/unit/%s/unit.json is missing" % unit
        return [test]
    with open(path) as handle:
        spec = json.load(handle)
    builds = spec.get("builds") or [{}]
    picked = range(len(builds)) if index == "" else [int(index)]
    tests = []
    for i in picked:
        test = Test("unit/%s:%d" % (unit, i), "unit", unit=unit, index=i)
        test.top = spec["top"]
        test.dut = spec.get("dut", spec["top"].replace("tb_", "stn_", 1))
        test.files = ["-f", spec["filelist"]]
        test.params = dict(builds[i])
        test.plusargs = dict(spec.get("plusargs", {}))
        test.pre = list(spec.get("pre", []))
        tests.append(test)
    return tests


def select(entries, patterns):
    tests = []
    for entry, seed in entries:
        if entry.startswith("unit/"):
            if seed is not None:
                raise SystemExit("%s: a unit testbench takes no seed" % entry)
            candidates = unit_tests(entry)
        elif seed is None:
            candidates = [Test(entry, "case", scenario=entry)]
        else:
            candidates = [Test("%s:seed%d" % (entry, seed), "case", scenario=entry, seed=seed)]
        for test in candidates:
            if not patterns or any(fnmatch.fnmatch(test.name, p) or p in test.name for p in patterns):
                tests.append(test)
    return tests


# CASE GENERATION
def prepare(test):
    if test.status:
        return test
    shutil.rmtree(test.case_dir, ignore_errors=True)
    built = os.path.join(INPUTS, os.path.basename(test.case_dir)) if INPUTS else ""
    env = dict(os.environ, CASE_DIR=test.case_dir)
    if os.path.isdir(built):
        # Copied, not linked, because the simulation writes its results into the case folder
        shutil.copytree(built, test.case_dir)
        commands = []
    elif test.kind == "case" and test.block == "dm":
        commands = [[sys.executable, dm_generator(), test.scenario, "--out", test.case_dir]]
    elif test.kind == "case" and test.block == "hdr":
        commands = [[sys.executable, HDR_GENERATOR, test.scenario, "--out", test.case_dir,
                     "--seed", str(seed_of(test))]]
    elif test.kind == "case" and test.block == "ltm":
        commands = [[sys.executable, LTM_GENERATOR, test.scenario, "--out", test.case_dir]]
    elif test.kind == "case":
        commands = [[sys.executable, "dv/model/gen_case.py", test.scenario, "--out", test.case_dir]]
    else:
        commands = [["bash", "-c", command] for command in test.pre]
    os.makedirs(test.case_dir, exist_ok=True)
    for command in commands:
        result = subprocess.run(command, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
        with open(os.path.join(test.case_dir, "prepare.log"), "a") as log:
            log.write("$ %s\n%s\n" % (" ".join(shlex.quote(w) for w in command), result.stdout))
        if result.returncode != 0:
            test.status = "FAIL"
            test.detail = "case preparation failed: " + last_line(result.stdout)
            return test
    if test.kind == "case":
        with open(os.path.join(test.case_dir, "config.json")) as handle:
            test.config = json.load(handle)
        build = test.config.get("build", {})
        if test.block == "dm":
            unknown = sorted(set(build) - set(DM_PARAMETERS))
            if unknown:
                test.status = "FAIL"
                test.detail = "build parameters the demosaic does not have: %s" % ", ".join(unknown)
                return test
            params = dict(DM_DEFAULT_BUILD)
        elif test.block == "hdr":
            unknown = sorted(set(build) - set(HDR_PARAMETERS))
            if unknown:
                test.status = "FAIL"
                test.detail = "build parameters the HDR block does not have: %s" % ", ".join(unknown)
                return test
            params = dict(HDR_DEFAULT_BUILD)
        elif test.block == "ltm":
            unknown = sorted(set(build) - set(LTM_PARAMETERS))
            if unknown:
                test.status = "FAIL"
                test.detail = "build parameters the tone mapper does not have: %s" % ", ".join(unknown)
                return test
            params = dict(LTM_DEFAULT_BUILD)
        else:
            params = dict(DEFAULT_BUILD)
        params.update(build)
        test.params = params
        test.plusargs = dict(test.config.get("plusargs", {}))
        test.plusargs["case_dir"] = test.case_dir
        test.files = {"dm": dm_files, "hdr": hdr_files, "ltm": ltm_files}.get(test.block, top_files)()
    else:
        test.plusargs = {k: str(v).replace("$CASE_DIR", test.case_dir) for k, v in test.plusargs.items()}
    return test


def top_files():
    macros = sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "dv/macros/*.v")))
    return ["-f", RTL_LIST] + macros + ["-f", TB_LIST]


def dm_files():
    macros = sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "dv/macros/*.v")))
    return ["-f", DM_RTL_LIST] + macros + ["-f", DM_TB_LIST]


def hdr_files():
    macros = sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "dv/macros/*.v")))
    return ["-f", HDR_RTL_LIST] + macros + ["-f", HDR_TB_LIST]


def seed_of(test):
    return SEED if test.seed is None else test.seed


def ltm_files():
    macros = sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "dv/macros/*.v")))
    return ["-f", LTM_RTL_LIST] + macros + ["-f", LTM_TB_LIST]


def last_line(text):
    lines = [line for line in text.strip().splitlines() if line.strip()]
    return lines[-1].strip() if lines else ""


# BUILDS
def list_sources(files):
    """Every source a file list names, for the rebuild stamp"""
    sources = []
    pending = list(files)
    while pending:
        word = pending.pop(0)
        if word == "-f":
            path = os.path.join(ROOT, pending.pop(0))
            sources.append(path)
            if os.path.isfile(path):
                with open(path) as handle:
                    for line in handle:
                        line = line.split("//", 1)[0].strip()
                        if not line:
                            continue
                        if line.startswith("+incdir+"):
                            for folder in line[len("+incdir+"):].split("+"):
                                sources.extend(sorted(glob.glob(os.path.join(ROOT, folder, "*"))))
                        elif line.startswith("-f "):
                            pending[0:0] = ["-f", line[3:].strip()]
                        elif not line.startswith(("-", "+")):
                            sources.append(os.path.join(ROOT, line))
        elif not word.startswith(("-", "+")):
            sources.append(os.path.join(ROOT, word))
    return sources


def build_name(sim, test):
    parts = [sim, test.top] + ["%s%s" % (SHORT[k], test.params[k]) for k in PARAMETERS if k in test.params]
    parts += ["%s%s" % (k, v) for k, v in sorted(test.params.items()) if k not in SHORT]
    return "-".join(parts)


def missing_files(files):
    missing = []
    pending = list(files)
    while pending:
        word = pending.pop(0)
        if word == "-f":
            path = pending.pop(0)
            if not os.path.isfile(os.path.join(ROOT, path)):
                missing.append(path)
    return missing


@contextlib.contextmanager
def build_lock(build_dir, mode):
    """Other runs in the same tree may share a build: compile alone, run together"""
    os.makedirs(SIMS, exist_ok=True)
    with open(build_dir + ".lock", "w") as handle:
        fcntl.flock(handle, mode)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def compile_build(sim, recipe, jobs, tests):
    test = tests[0]
    name = build_name(sim, test)
    build_dir = os.path.join(SIMS, name)
    try:
        with build_lock(build_dir, fcntl.LOCK_EX):
            return compile_locked(sim, recipe, jobs, test, name, build_dir)
    except Exception as error:  # noqa: BLE001
        return name, build_dir, "compile: %s" % error


def compile_locked(sim, recipe, jobs, test, name, build_dir):
    values = {"build_dir": build_dir, "top": test.top, "dut": test.dut, "jobs": str(jobs),
              "files": test.files, "params": param_words(recipe, test.params), "seed": str(SEED),
              "plusargs": []}
    missing = missing_files(test.files)
    if missing:
        return name, build_dir, "file list %s is missing" % ", ".join(missing)
    if not recipe.get("compile"):
        os.makedirs(build_dir, exist_ok=True)
        return name, build_dir, None
    command = expand(recipe["compile"], values)
    digest = hashlib.sha256(" ".join(command).encode())
    for path in list_sources(test.files):
        if os.path.isfile(path):
            with open(path, "rb") as handle:
                digest.update(path.encode() + handle.read())
    stamp = os.path.join(build_dir, "stamp")
    if os.path.isfile(stamp) and open(stamp).read() == digest.hexdigest():
        return name, build_dir, None
    shutil.rmtree(build_dir, ignore_errors=True)
    os.makedirs(build_dir, exist_ok=True)
    log_path = os.path.join(build_dir, "compile.log")
    with open(log_path, "w") as log:
        log.write("$ %s\n" % " ".join(shlex.quote(w) for w in command))
        log.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=COMPILE_TIMEOUT)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = -1
    if code != 0:
        with open(log_path) as log:
            errors = [line.strip() for line in log if ERROR_LINE.search(line)]
        return name, build_dir, "compile failed (%s): %s" % (os.path.relpath(log_path, ROOT),
                                                           errors[0] if errors else "exit %d" % code)
    with open(stamp, "w") as handle:
        handle.write(digest.hexdigest())
    return name, build_dir, None


def param_words(recipe, params):
    """Only the values that differ from the RTL defaults are overridden, as the Makefile does"""
    return [recipe["param"].format(name=k, value=v) for k, v in params.items()
            if DEFAULT_BUILD.get(k) != v]


# SCHEDULING
class JobSlots:
    """Slots of make's jobserver, when make passes one, so that the phases of make ci share
    one budget of cores. Without one, the pool size alone limits the parallel steps."""

    OWN = "own"
    LOCAL = "local"

    def __init__(self):
        self.own = True
        self.lock = threading.Lock()
        self.fifo = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and os.path.exists(match.group(1)):
            self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)

    def take(self):
        """A free slot, or None. The slot that started this process is used first."""
        with self.lock:
            if self.own:
                self.own = False
                return self.OWN
        if self.fifo is None:
            return self.LOCAL
        try:
            return os.read(self.fifo, 1) or None
        except BlockingIOError:
            return None

    def give(self, token):
        if token == self.OWN:
            with self.lock:
                self.own = True
        elif token != self.LOCAL:
            os.write(self.fifo, token)


def schedule(jobs, slots, steps, finished=None):
    """Run (priority, step) pairs, the highest priority first, each on a slot of its own.
    finished gets each step's result and may return further steps."""
    queue = []
    order = itertools.count()

    def push(pairs):
        for priority, step in pairs or []:
            heapq.heappush(queue, (-priority, next(order), step))

    push(steps)
    wake_read, wake_write = os.pipe()
    running = {}
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            while queue or running:
                while queue and len(running) < jobs:
                    token = slots.take()
                    if token is None:
                        break
                    future = pool.submit(heapq.heappop(queue)[2])
                    running[future] = token
                    future.add_done_callback(lambda _: os.write(wake_write, b"."))

                # Sleep until a step ends or, with steps waiting, the jobserver has a slot
                waits = [wake_read]
                if queue and len(running) < jobs and slots.fifo is not None:
                    waits.append(slots.fifo)
                if wake_read in wait_readable(waits, [], [])[0]:
                    os.read(wake_read, 4096)
                for future in [f for f in running if f.done()]:
                    slots.give(running.pop(future))
                    if finished:
                        push(finished(future.result()))
    finally:
        for token in running.values():
            slots.give(token)
        os.close(wake_read)
        os.close(wake_write)


# RUNS
def guarded(step, *args):
    """A step that raises marks its test failed instead of stopping the run"""
    test = args[-1]
    try:
        return step(*args)
    except Exception as error:  # noqa: BLE001
        test.status = "FAIL"
        test.detail = "%s: %s" % (step.__name__, error)
        return test


def run_test(sim, recipe, test):
    start = time.time()
    values = {"build_dir": test.build_dir, "top": test.top, "dut": test.dut, "jobs": "1",
              "files": test.files, "params": param_words(recipe, test.params), "seed": str(seed_of(test)),
              "plusargs": [recipe["plusarg"].format(name=k, value=v) for k, v in test.plusargs.items()]}
    command = expand(recipe["run"], values)
    log_path = os.path.join(test.case_dir, "sim.log")
    with open(log_path, "w") as log:
        log.write("$ %s\n" % " ".join(shlex.quote(w) for w in command))
        log.flush()
        try:
            with build_lock(test.build_dir, fcntl.LOCK_SH):
                result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=RUN_TIMEOUT)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    with open(log_path) as log:
        lines = log.read().splitlines()[1:]
    errors = [line.strip() for line in lines if ERROR_LINE.search(line)]
    test.seconds = time.time() - start
    if code is None:
        test.status, test.detail = "FAIL", "simulation ran past %d s" % RUN_TIMEOUT
    elif errors:
        test.status, test.detail = "FAIL", errors[0]
    elif code != 0:
        test.status, test.detail = "FAIL", "simulator exit %d: %s" % (code, last_line("\n".join(lines)))
    elif test.kind == "case":
        if "TEST PASSED" in lines:
            test.status = "PASS"
        else:
            test.status, test.detail = "FAIL", "no pass line: " + last_line("\n".join(lines))
    else:
        summary = [SUMMARY_LINE.match(line) for line in lines]
        summary = [m for m in summary if m]
        if not summary:
            test.status, test.detail = "FAIL", "no summary line"
        else:
            passed, failed = int(summary[-1].group(1)), int(summary[-1].group(2))
            test.status = "PASS" if failed == 0 and passed > 0 else "FAIL"
            test.detail = "%d passed, %d failed" % (passed, failed)
    if test.status == "PASS" and test.kind == "case" and test.config.get("measure"):
        measure(test)
    return test


def measure(test):
    script = {"dm": DM_TARGETS, "hdr": HDR_TARGETS, "ltm": LTM_TARGETS}.get(test.block, "dv/model/targets.py")
    command = [sys.executable, script, test.case_dir, "--measure"] + test.config["measure"]
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(test.case_dir, "measure.log"), "w") as log:
        log.write(result.stdout)
    figures = "; ".join(line.strip() for line in result.stdout.splitlines() if line.strip())
    test.detail = figures
    if result.returncode != 0:
        test.status = "FAIL"


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Build and run the top-level and unit tests")
    parser.add_argument("patterns", nargs="*", help="run only tests whose name matches")
    parser.add_argument("--sim", default=None, help="simulator recipe (default: %s)" % default_simulator())
    parser.add_argument("--list", default="dv/tests/ci.txt", help="test list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="parallel runs")
    parser.add_argument("--keep", action="store_true", help="keep the case folders of passing tests")
    parser.add_argument("--rtl", default=RTL_LIST, help="file list of the top level")
    parser.add_argument("--tb", default=TB_LIST, help="file list of the top-level testbench")
    parser.add_argument("--dm-rtl", default=DM_RTL_LIST, help="file list of the demosaic")
    parser.add_argument("--dm-tb", default=DM_TB_LIST, help="file list of the demosaic testbench")
    parser.add_argument("--hdr-rtl", default=HDR_RTL_LIST, help="file list of the HDR block")
    parser.add_argument("--hdr-tb", default=HDR_TB_LIST, help="file list of the HDR testbench")
    parser.add_argument("--ltm-rtl", default=LTM_RTL_LIST, help="file list of the tone mapper")
    parser.add_argument("--ltm-tb", default=LTM_TB_LIST, help="file list of the tone mapper testbench")
    parser.add_argument("--seed", type=int, default=SEED,
                        help="simulator seed, and the draws of the HDR case builder")
    parser.add_argument("--cases", default=CASES, help="folder of the case folders")
    parser.add_argument("--prepare-only", action="store_true", help="build the case folders and stop")
    parser.add_argument("--inputs", help="case folders built by --prepare-only, copied instead of built again")
    args = parser.parse_args()
    globals()["CASES"] = os.path.abspath(args.cases)
    globals()["RTL_LIST"] = args.rtl
    globals()["TB_LIST"] = args.tb
    globals()["DM_RTL_LIST"] = args.dm_rtl
    globals()["DM_TB_LIST"] = args.dm_tb
    globals()["HDR_RTL_LIST"] = args.hdr_rtl
    globals()["HDR_TB_LIST"] = args.hdr_tb
    globals()["LTM_RTL_LIST"] = args.ltm_rtl
    globals()["LTM_TB_LIST"] = args.ltm_tb
    globals()["SEED"] = args.seed
    if args.inputs:
        globals()["INPUTS"] = os.path.abspath(args.inputs)
        with open(os.path.join(INPUTS, "inputs.json")) as handle:
            built_seed = json.load(handle)["seed"]
        if built_seed != SEED:
            raise SystemExit("%s holds cases built at seed %d, not %d" % (args.inputs, built_seed, SEED))

    sim = args.sim or default_simulator()
    recipe = load_recipe(sim)
    entries = read_entries(os.path.join(ROOT, args.list))
    tests = select(entries, args.patterns)
    known_path = os.path.join(ROOT, "dv", "tests", "known_failing.txt")
    known = set(read_list(known_path)) if os.path.isfile(known_path) else set()
    for test in tests:
        test.known = test.name in known or test.name.split(":")[0] in known
    if not tests:
        print("no test selected")
        print("0 passed, 0 failed")
        return 1
    print("%d tests on %s, %d jobs" % (len(tests), sim, args.jobs), flush=True)

    slots = JobSlots()
    schedule(args.jobs, slots, [(0, functools.partial(guarded, prepare, t)) for t in tests])
    if args.prepare_only:
        return keep_inputs(tests)

    # One compile per build, shared by every test that needs it
    groups = {}
    for test in tests:
        if not test.status:
            groups.setdefault(build_name(sim, test), []).append(test)
    per_build = max(2, -(-2 * args.jobs // max(1, min(len(groups), args.jobs))))
    ran = []

    # A build's runs start as soon as it is compiled. The build of the costliest case
    # compiles first and that case runs first, so a long case does not start last and
    # set the length of the run.
    def finished(result):
        if isinstance(result, Test):
            report(result)
            return []
        name, build_dir, error = result
        for test in groups[name]:
            test.build_dir = build_dir
            if error:
                test.status, test.detail = "FAIL", error
        runs = [t for t in groups[name] if not t.status]
        ran.extend(runs)
        return [(case_cost(t), functools.partial(guarded, run_test, sim, recipe, t)) for t in runs]

    compiles = []
    for group in groups.values():
        step = functools.partial(compile_build, sim, recipe, per_build, group)
        compiles.append((max(case_cost(t) for t in group), step))
    schedule(args.jobs, slots, compiles, finished)
    for test in tests:
        if test not in ran:
            report(test)

    passed = sum(1 for t in tests if t.status == "PASS")
    failed = sum(1 for t in tests if t.status != "PASS" and not t.known)
    known_failed = sum(1 for t in tests if t.status != "PASS" and t.known)
    for test in tests:
        if test.status == "PASS" and not args.keep:
            shutil.rmtree(test.case_dir, ignore_errors=True)
    if known_failed:
        print("%d known failures" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


def keep_inputs(tests):
    """A folder whose preparation failed is removed, so that every run copying these folders
    prepares that case itself and reports the failure"""
    failed = [t for t in tests if t.status]
    for test in failed:
        shutil.rmtree(test.case_dir, ignore_errors=True)
        print("%-10s %-36s %s" % ("FAIL", test.name, test.detail), flush=True)
    os.makedirs(CASES, exist_ok=True)
    with open(os.path.join(CASES, "inputs.json"), "w") as handle:
        json.dump({"seed": SEED}, handle)
    print("%d case folders prepared, %d failed" % (len(tests) - len(failed), len(failed)))
    return 1 if failed else 0


def case_cost(test):
    if test.kind != "case" or not os.path.isdir(test.case_dir):
        return 0
    size = sum(os.path.getsize(os.path.join(test.case_dir, name)) for name in os.listdir(test.case_dir)
               if os.path.isfile(os.path.join(test.case_dir, name)))
    # A sink that stalls in long runs holds the case for many clocks a beat
    stall_run = int(test.plusargs.get("sink_stall_run", 0)) if test.plusargs.get("sink_stall_pct") else 0
    return size * (1 + stall_run // 4)


def report(test):
    if test.status == "PASS":
        label = "PASS"
    elif test.known:
        label = "KNOWN FAIL"
    else:
        label = "FAIL"
    where = ""
    if test.status != "PASS" and os.path.isdir(test.case_dir):
        where = " [%s]" % os.path.relpath(test.case_dir, ROOT)
    detail = (": " + test.detail) if test.detail else ""
    print("%-10s %-36s %6.1f s%s%s" % (label, test.name, test.seconds, detail, where), flush=True)


if __name__ == "__main__":
    sys.exit(main())
