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
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

SIMULATORS = ("verilator", "sim2")
EXPECTS = ("pass", "known")
C_SUFFIXES = (".c",)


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


def verilator_steps(test, folder, options):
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
    seed = seed_of(test["plusargs"])
    steps.append(shlex.split(options.verilator) + [
        "--top-module", test["top"], "-Mdir", str(folder / "obj"), "-o", "Vtest",
        "-CFLAGS", options.cflags, "-f", str(sources)] + objects)
    steps.append([str(folder / "obj" / "Vtest"), f"+verilator+seed+{seed}",
                  f"+verilator+coverage+file+{folder / 'coverage.dat'}"] +
                 shlex.split(options.verilator_run) + test["plusargs"] + [f"+outdir={folder}"])
    return steps


def sim2_steps(test, folder, options):
    seed = seed_of(test["plusargs"])
    return [shlex.split(options.sim2) + [
        "--cache", str(folder / "cache"), "-f", test["filelist"], "--top", test["top"],
        "--seed", seed] + test["plusargs"] + [f"+outdir={folder}"]]


def run_test(test, options):
    folder = Path(options.build) / test["name"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    start = time.monotonic()
    deadline = start + options.timeout
    reason = None
    with open(folder / "test.log", "w") as log:
        try:
            builder = verilator_steps if test["simulator"] == "verilator" else sim2_steps
            steps = builder(test, folder, options)
        except (OSError, ValueError) as error:
            steps = []
            reason = f"file list: {error}"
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
    if reason is None:
        failures = [line for line in lines
                    if any(pattern in line for pattern in patterns)]
        if failures:
            reason = f"log: {failures[0].strip()[:100]}"
        elif not any(line.strip() == options.pass_line for line in lines):
            reason = f"no line {options.pass_line}"
    return test, reason, time.monotonic() - start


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
    parser.add_argument("--pass-line", default="TEST PASSED")
    parser.add_argument("--fail-patterns", default="TEST FAILED",
                        help="log texts that fail a test, separated by |")
    parser.add_argument("--only", default="", help="run only the tests of these names")
    options = parser.parse_args()

    tests, errors = parse_list(options.list)
    if options.only:
        tests = [test for test in tests if test["name"] in options.only.split()]
    for error in errors:
        print(f"FAIL        {error}")
    counts = dict(passed=0, failed=len(errors), known=0, known_passing=0)
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_test, test, options) for test in tests]
        for future in as_completed(futures):
            test, reason, seconds = future.result()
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
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    print(f"{counts['known']} known issues ({counts['known_passing']} of them passing)")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
