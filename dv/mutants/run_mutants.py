#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : apply each planted fault to a copy and run its test
# ============================================================================
"""Run every mutant of the mutant table against its test, each on its own copy.

A mutant is found by its old text: on its recorded line, or else on the one
line of its file that holds that text. A mutant counts as killed only when its
test fails while the same test passes on an unchanged copy. A build error or a
wall-clock time-out is reported as such and fails the run.
"""

import argparse
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPIED = ("rtl", "dv", "sw", "tools", "Makefile")
COLUMNS = ("id", "unit", "kind", "file", "line", "old", "new", "test", "result")
SETTLED = ("waived", "equivalent")
BUILD_JOBS = 2
BUILD_TIMEOUT = 1800
VERILATOR = []

# Test list and file lists are read by the test runner's own functions
_spec = importlib.util.spec_from_file_location("run_tests", ROOT / "tools/run_tests.py")
run_tests_module = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(run_tests_module)


# ============================================================================
# Table
# ============================================================================
def read_table(path):
    header, rows = [], []
    with open(path, newline="") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                header.append(line)
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}:{number}: {len(fields)} columns, {len(COLUMNS)} expected")
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(path, header, rows):
    with open(path, "w", newline="") as handle:
        handle.writelines(header)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


# ============================================================================
# Copies and faults
# ============================================================================
def make_copy(folder):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, folder / name, ignore=shutil.ignore_patterns("build", "__pycache__"))
        else:
            shutil.copy2(source, folder / name)


def find_line(lines, recorded, old):
    """Index of the line that holds the old text, or an error message."""
    if 0 < recorded <= len(lines) and lines[recorded - 1].strip() == old:
        return recorded - 1, None
    matches = [index for index, line in enumerate(lines) if line.strip() == old]
    if len(matches) == 1:
        return matches[0], None
    if not matches:
        return None, f"old text not found: {old}"
    return None, f"old text on {len(matches)} lines and not on line {recorded}: {old}"


def plant(folder, mutant):
    path = folder / mutant["file"]
    lines = path.read_text().splitlines(keepends=True)
    index, error = find_line(lines, int(mutant["line"]), mutant["old"])
    if error:
        return None, error
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + mutant["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1, None


def check_rows(rows):
    """Errors that stop the run before any build: a missing test, a file its
    model does not hold, or an old text that is not found."""
    tests, _ = run_tests_module.parse_list(str(ROOT / "dv/tests.list"))
    tests = {test["name"]: test for test in tests}
    errors = []
    for row in rows:
        test = tests.get(row["test"])
        if test is None or test["simulator"] == "script":
            errors.append(f"{row['id']}: {row['test']} is no simulation test of the list")
            continue
        try:
            files = run_tests_module.expand_filelist(test["filelist"])
        except (OSError, ValueError) as error:
            errors.append(f"{row['id']}: file list of {row['test']}: {error}")
            continue
        if row["file"] not in files:
            errors.append(f"{row['id']}: {row['file']} is not in {test['filelist']}")
        lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
        _, error = find_line(lines, int(row["line"]), row["old"])
        if error:
            errors.append(f"{row['id']}: {row['file']}: {error}")
    return errors


# ============================================================================
# Runs
# ============================================================================
def run_tests(folder, tests, timeout, jobs=1):
    """Outcome of each test on one copy: pass, fail, build or time-out, with detail."""
    command = ["make", "--no-print-directory", "test", f"TESTS={' '.join(tests)}", f"JOBS={jobs}",
               f"BUILD={folder / 'build'}", f"TEST_TIMEOUT={timeout}",
               f"BUILD_TIMEOUT={BUILD_TIMEOUT}"] + VERILATOR
    log_path = folder / "run.log"
    # The model build takes its compile jobs from nproc, which reads
    # OMP_NUM_THREADS, so that parallel mutants do not each take every core
    environment = dict(os.environ, OMP_NUM_THREADS=str(BUILD_JOBS))
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  env=environment, timeout=BUILD_TIMEOUT + timeout + 60).returncode
        except subprocess.TimeoutExpired:
            seconds = time.monotonic() - start
            return {test: ("time-out", f"no result after {seconds:.0f} s", seconds)
                    for test in tests}
    seconds = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    outcomes = {}
    for test in tests:
        status = re.search(rf"^(PASS|FAIL)\s+{re.escape(test)} \([^)]*\)(?:: (.*))?$", text, re.M)
        if status is None:
            outcomes[test] = ("error", f"no result line for {test} (make exited with {code})", seconds)
        elif status.group(1) == "PASS":
            outcomes[test] = ("pass", "", seconds)
        else:
            reason = status.group(2) or ""
            if reason.startswith("build:") or reason.startswith("file list:"):
                outcomes[test] = ("build", reason, seconds)
            elif reason.startswith("time-out"):
                outcomes[test] = ("time-out", reason, seconds)
            else:
                outcomes[test] = ("fail", reason, seconds)
    return outcomes


def run_mutant(mutant, build, timeout):
    folder = build / mutant["id"]
    make_copy(folder)
    line, error = plant(folder, mutant)
    if error:
        return mutant, "error", error, 0.0
    outcome, detail, seconds = run_tests(folder, [mutant["test"]], timeout)[mutant["test"]]
    if line != int(mutant["line"]):
        detail = f"found on line {line}; {detail}"
    return mutant, outcome, detail, seconds


def run_baseline(tests, build, timeout):
    """Every test of the table once on an unchanged copy, sharing its models."""
    folder = build / "baseline"
    make_copy(folder)
    return run_tests(folder, tests, timeout, jobs=2)


def verdict(mutant, outcome, baseline):
    """Result of one mutant and whether it fails the run."""
    settled = mutant["result"].split(":", 1)[0] in SETTLED
    if outcome == "fail" and baseline == "pass":
        return "killed", False
    if outcome == "fail":
        return f"no verdict, test fails unchanged ({baseline})", True
    if outcome == "pass":
        return ("survived, " + mutant["result"]) if settled else "survived", not settled
    return outcome, True


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600, help="seconds for one test run")
    parser.add_argument("--only", default="", help="run only the mutants of these ids")
    parser.add_argument("--verilator", default="", help="Verilator command of the test builds")
    parser.add_argument("--write-results", action="store_true",
                        help="write the measured results into the result column")
    options = parser.parse_args()

    header, rows = read_table(options.table)
    if options.verilator:
        VERILATOR.append(f"VERILATOR={options.verilator}")
    if options.only:
        rows_run = [row for row in rows if row["id"] in options.only.split()]
        if not rows_run:
            sys.exit(f"no mutant of the table is named by --only {options.only!r}")
    else:
        rows_run = rows
    build = Path(options.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    os.chdir(ROOT)
    errors = check_rows(rows_run)
    for error in errors:
        print(f"ERROR     {error}")
    if errors:
        return 1

    # Mutants of the top-level testbench build longest, so they start first
    tops = {}
    for line in (ROOT / "dv/tests.list").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) >= 3:
            tops[words[0]] = words[2]
    rows_run = sorted(rows_run, key=lambda row: tops.get(row["test"]) != "cm_tb")

    # The unchanged copy runs in the pool beside the mutants
    start = time.monotonic()
    baselines, outcomes = {}, {}
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_baseline, sorted({row["test"] for row in rows_run}), build,
                               options.timeout)]
        futures += [pool.submit(run_mutant, row, build, options.timeout) for row in rows_run]
        for future in as_completed(futures):
            result = future.result()
            if isinstance(result, dict):
                baselines.update(result)
                for test, (outcome, detail, seconds) in sorted(result.items()):
                    print(f"{'BASELINE':<9} {test}: {outcome} ({seconds:.0f} s) {detail}", flush=True)
            else:
                outcomes[result[0]["id"]] = result[1:]
                print(f"{'MUTANT':<9} {result[0]['id']}: {result[1]} ({result[3]:.0f} s) {result[2]}",
                      flush=True)

    failed = 0
    counts = {}
    print()
    for row in rows_run:
        outcome, detail, seconds = outcomes[row["id"]]
        result, fails = verdict(row, outcome, baselines[row["test"]][0])
        failed += fails
        counts[result.split(",")[0]] = counts.get(result.split(",")[0], 0) + 1
        print(f"{'FAIL' if fails else 'OK':<5} {row['id']:<4} {row['file']}:{row['line']:<5} "
              f"{row['test']:<34} {result}{': ' + detail if detail else ''}")
        if options.write_results and not row["result"].startswith(SETTLED):
            row["result"] = "killed" if result == "killed" else result
    print()
    print(", ".join(f"{count} {name}" for name, count in sorted(counts.items())) +
          f", {time.monotonic() - start:.0f} s with {options.jobs} jobs")
    if options.write_results:
        write_table(options.table, header, rows)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
