#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build and run every test of the test list
# ============================================================================
"""Run the tests of a test list on Verilator or Poppy and judge their logs.

A list line reads NAME SIMULATOR TOP FILELIST EXPECT [PLUSARGS...]. Paths are
relative to the repository root, which is the working folder of every step.
"""

import argparse
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib
from pathlib import Path

SIMULATORS = ("verilator", "sim2", "script")
EXPECTS = ("pass", "known")
C_SUFFIXES = (".c",)
COMPILE_ERROR = re.compile(r"^\S+:\d+:(\d+:)? error: ")


def parse_list(path):
    tests, errors = [], []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 5 or words[1] not in SIMULATORS or words[4] not in EXPECTS:
            errors.append(f"{path}:{number}: malformed test line: {line.strip()}")
            continue
        name, simulator, top, filelist, expect = words[:5]
        tests.append(dict(name=name, simulator=simulator, top=top, filelist=filelist,
                          expect=expect, plusargs=words[5:]))
    names = [test["name"] for test in tests]
    for name in sorted({name for name in names if names.count(name) > 1}):
        errors.append(f"{path}: test name {name} is used twice")
    return tests, errors


def expand_filelist(path, seen=None):
    """Words of a file list with nested -f lists expanded in place."""
    seen = set() if seen is None else seen
    if path in seen:
        raise ValueError(f"file list {path} includes itself")
    seen.add(path)
    words = []
    lines = Path(path).read_text().splitlines()
    tokens = []
    for line in lines:
        line = line.split("//", 1)[0]
        if line.lstrip().startswith("#"):
            continue
        tokens += shlex.split(os.path.expandvars(line))
    index = 0
    while index < len(tokens):
        if tokens[index] in ("-f", "-F") and index + 1 < len(tokens):
            words += expand_filelist(tokens[index + 1], seen)
            index += 2
            continue
        words.append(tokens[index])
        index += 1
    seen.discard(path)
    return words


def seed_of(plusargs):
    for word in plusargs:
        if word.startswith("+seed="):
            return word.split("=", 1)[1]
    return "1"


def run_step(command, log, deadline, cwd):
    """Run one command into the log; returns its exit code, or None on time-out."""
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return None
    log.write(f"$ {shlex.join(command)}\n")
    log.flush()
    try:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
    except OSError as error:
        log.write(f"cannot start {command[0]}: {error}\n")
        return 127
    try:
        return process.wait(timeout=remaining)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def verilator_build_folder(test, options):
    key = f"{test['top']} {test['filelist']}".encode()
    return Path(options.build).resolve() / "_verilator" / f"{test['top']}_{zlib.crc32(key):08x}"


def verilator_build_steps(test, folder, options):
    """Steps that build one Verilator model, shared by every test of its top and list."""
    words = expand_filelist(test["filelist"])
    c_sources = [word for word in words if word.endswith(C_SUFFIXES)]
    others = [word for word in words if not word.endswith(C_SUFFIXES)]
    steps, objects = [], []
    for source in c_sources:
        target = (folder / (Path(source).stem + ".o")).resolve()
        steps.append(shlex.split(options.cc) + shlex.split(options.cflags) +
                     ["-c", source, "-o", str(target)])
        objects.append(str(target))
    sources = folder / "sources.f"
    sources.write_text("\n".join(shlex.quote(word) for word in others) + "\n")
    steps.append(shlex.split(options.verilator) + [
        "--top-module", test["top"], "-Mdir", str(folder / "obj"), "-o", "Vtest",
        "-f", str(sources)] + objects)
    return steps


def verilator_steps(test, folder, options):
    seed = seed_of(test["plusargs"])
    model = verilator_build_folder(test, options) / "obj" / "Vtest"
    return [[str(model), f"+verilator+seed+{seed}",
             f"+verilator+coverage+file+{folder / 'coverage.dat'}"] +
            shlex.split(options.verilator_run) + test["plusargs"] + [f"+outdir={folder}"]]


def sim2_steps(test, folder, options):
    seed = seed_of(test["plusargs"])
    extra = []
    for word in test["plusargs"]:
        if word.startswith("+random_state="):
            extra += shlex.split(options.sim2_random.replace("{seed}", word.split("=", 1)[1]))
    return [shlex.split(options.sim2) + [
        "--cache", str(folder / "cache"), "-f", test["filelist"], "--top", test["top"],
        "--seed", seed] + extra + test["plusargs"] + [f"+outdir={folder}"]]


def earlier_tests(test):
    """Tests named in the TOP column of a script line, none for -."""
    return [] if test["top"] == "-" else test["top"].split(",")


def script_steps(test, folder, options):
    """A Python check: TOP names the earlier tests whose files it reads (- for none),
    FILELIST the script. An argument holding {after} is given once for each
    earlier test, in the order of TOP."""
    afters = [str(Path(options.build) / name) for name in earlier_tests(test)]
    words = []
    for word in test["plusargs"]:
        word = word.replace("{outdir}", str(folder))
        if "{after}" in word:
            words += [word.replace("{after}", after) for after in afters]
        else:
            words.append(word)
    return [[sys.executable, test["filelist"]] + words]


def run_test(test, options):
    folder = Path(options.build) / test["name"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    start = time.monotonic()
    deadline = start + options.timeout
    reason = None
    with open(folder / "test.log", "w") as log:
        builders = dict(verilator=verilator_steps, sim2=sim2_steps, script=script_steps)
        try:
            steps = builders[test["simulator"]](test, folder, options)
        except (OSError, ValueError) as error:
            steps = []
            reason = f"file list: {error}"
        if test["simulator"] == "verilator":
            build_reason = options.built.get(str(verilator_build_folder(test, options)))
            if build_reason:
                steps, reason = [], f"build: {build_reason}"
        if test["simulator"] == "script":
            for name in earlier_tests(test):
                if options.results.get(name, "missing"):
                    steps = []
                    reason = f"earlier test {name}: {options.results.get(name, 'not run')}"
                    break
        for command in steps:
            code = run_step(command, log, deadline, os.getcwd())
            if code is None:
                reason = f"time-out after {options.timeout} s"
                break
            if code != 0:
                reason = f"{Path(command[0]).name} exited with {code}"
                break
    text = (folder / "test.log").read_text(errors="replace")
    lines = text.splitlines()
    patterns = [pattern for pattern in options.fail_patterns.split("|") if pattern]
    failures = [line for line in lines if any(pattern in line for pattern in patterns)]
    if reason is not None and " exited with " in reason:
        # Poppy compiles and runs in one step, so its exit code alone does not
        # tell a failed test from a source that did not compile
        errors = [line for line in lines if COMPILE_ERROR.match(line)]
        if failures:
            reason = f"log: {failures[0].strip()[:100]}"
        elif test["simulator"] == "sim2" and errors:
            reason = f"build: {errors[0].strip()[:100]}"
    if reason is None:
        if failures:
            reason = f"log: {failures[0].strip()[:100]}"
        elif test["simulator"] != "script" and \
                not any(line.strip() == options.pass_line for line in lines):
            reason = f"no line {options.pass_line}"
    return test, reason, time.monotonic() - start


def build_model(test, options):
    """Builds one Verilator model; returns its folder and a failure reason or None."""
    folder = verilator_build_folder(test, options)
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    deadline = time.monotonic() + options.build_timeout
    reason = None
    with open(folder / "build.log", "w") as log:
        try:
            steps = verilator_build_steps(test, folder, options)
        except (OSError, ValueError) as error:
            steps, reason = [], f"file list: {error}"
        for command in steps:
            code = run_step(command, log, deadline, os.getcwd())
            if code is None:
                reason = f"time-out after {options.build_timeout} s"
                break
            if code != 0:
                reason = f"{Path(command[0]).name} exited with {code}"
                break
    return str(folder), reason


# ============================================================================
# Scheduling
# ============================================================================
PRIORITY_BUILD = 0
PRIORITY_LONG = 1
PRIORITY_VERILATOR = 2
PRIORITY_SIM2 = 3
PRIORITY_SCRIPT = 4


def is_long(test, first):
    """A run named in --first, or given a length in microseconds or records, is
    one of the long runs."""
    return test["name"] in first or \
        any(word.startswith(("+us=", "+records=")) for word in test["plusargs"])


def start_order(test, first):
    """Tests of --first in its order, then the other long runs, then the rest."""
    if test["name"] in first:
        return 0, first.index(test["name"])
    return (1 if is_long(test, first) else 2), 0


class Scheduler:
    """Worker threads that take jobs lowest priority first, in submission order."""

    def __init__(self, workers):
        self.jobs = queue.PriorityQueue()
        self.done = queue.Queue()
        self.pending = 0
        self.order = 0
        self.lock = threading.Lock()
        for _ in range(workers):
            threading.Thread(target=self.work, daemon=True).start()

    def submit(self, priority, key, function):
        with self.lock:
            self.pending += 1
            self.order += 1
            self.jobs.put((priority, self.order, key, function))

    def work(self):
        while True:
            _, _, key, function = self.jobs.get()
            try:
                result = function()
            except Exception as error:  # reported as the job's failure
                result = error
            self.done.put((key, result))

    def results(self):
        while True:
            with self.lock:
                if self.pending == 0:
                    return
            key, result = self.done.get()
            with self.lock:
                self.pending -= 1
            if isinstance(result, Exception):
                raise result
            yield key, result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=600)
    parser.add_argument("--verilator", required=True)
    parser.add_argument("--verilator-run", default="")
    parser.add_argument("--cc", default="cc")
    parser.add_argument("--cflags", default="-O2")
    parser.add_argument("--sim2", required=True)
    parser.add_argument("--sim2-random", default="",
                        help="options for +random_state=N, with {seed} for N")
    parser.add_argument("--build-timeout", type=float, default=1800)
    parser.add_argument("--pass-line", default="TEST PASSED")
    parser.add_argument("--fail-patterns", default="TEST FAILED",
                        help="log texts that fail a test, separated by |")
    parser.add_argument("--only", default="", help="run only the tests of these names")
    parser.add_argument("--first", default="",
                        help="Verilator tests that start first once their model is built, in this order")
    options = parser.parse_args()
    first = options.first.split()

    tests, errors = parse_list(options.list)
    if options.only:
        tests = [test for test in tests if test["name"] in options.only.split()]
    for error in errors:
        print(f"FAIL        {error}")
    counts = dict(passed=0, failed=len(errors), known=0, known_passing=0)
    options.built, options.results = {}, {}

    # One Verilator model per top and file list. Builds start first, the
    # second simulator's tests fill the other workers meanwhile, and each
    # model's tests start once it is built, the long runs among them first.
    models = {}
    for test in tests:
        if test["simulator"] == "verilator":
            models.setdefault(str(verilator_build_folder(test, options)), []).append(test)
    # A script waits for every earlier test that it names
    waiting, dependents = {}, {}
    for test in tests:
        if test["simulator"] == "script" and earlier_tests(test):
            waiting[test["name"]] = set(earlier_tests(test))
            for name in waiting[test["name"]]:
                dependents.setdefault(name, []).append(test)

    # Models of the --first tests are built first
    scheduler = Scheduler(max(1, options.jobs))
    for folder, model_tests in sorted(models.items(), key=lambda item: not any(
            test["name"] in first for test in item[1])):
        scheduler.submit(PRIORITY_BUILD, ("build", folder),
                         lambda test=model_tests[0]: build_model(test, options))
    for test in tests:
        if test["simulator"] == "sim2":
            scheduler.submit(PRIORITY_SIM2, ("test", test), lambda t=test: run_test(t, options))
        elif test["simulator"] == "script" and not earlier_tests(test):
            scheduler.submit(PRIORITY_SCRIPT, ("test", test), lambda t=test: run_test(t, options))

    for (kind, item), result in scheduler.results():
        if kind == "build":
            folder, reason = result
            options.built[folder] = reason
            status = "built" if reason is None else f"BUILD FAILED: {reason}"
            print(f"{'MODEL':<11} {Path(folder).name}: {status}", flush=True)
            for test in sorted(models[folder], key=lambda t: start_order(t, first)):
                priority = PRIORITY_LONG if is_long(test, first) else PRIORITY_VERILATOR
                scheduler.submit(priority, ("test", test), lambda t=test: run_test(t, options))
            continue
        options.results[item["name"]] = result[1]
        report(result, counts)
        for script in dependents.pop(item["name"], []):
            waiting[script["name"]].discard(item["name"])
            if not waiting[script["name"]]:
                del waiting[script["name"]]
                scheduler.submit(PRIORITY_SCRIPT, ("test", script),
                                 lambda t=script: run_test(t, options))

    # Scripts whose earlier tests were not all run fail here
    for test in tests:
        if test["name"] in waiting:
            report(run_test(test, options), counts)
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    print(f"{counts['known']} known issues ({counts['known_passing']} of them passing)")
    return 1 if counts["failed"] else 0


def report(outcome, counts):
    test, reason, seconds = outcome
    if test["expect"] == "known":
        counts["known"] += 1
        counts["known_passing"] += reason is None
        status = "KNOWN-PASS" if reason is None else "KNOWN-FAIL"
    else:
        counts["passed" if reason is None else "failed"] += 1
        status = "PASS" if reason is None else "FAIL"
    detail = f": {reason}" if reason else ""
    print(f"{status:<11} {test['name']} ({test['simulator']}, {seconds:.1f} s){detail}",
          flush=True)

if __name__ == "__main__":
    sys.exit(main())
