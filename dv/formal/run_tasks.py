#!/usr/bin/env python3
# ============================================================================
# run_tasks.py : run the proof tasks in parallel and judge them
# ============================================================================
"""Run the SymbiYosys tasks of engine.sby, a few at a time, and judge each.

A task passes when SymbiYosys reports PASS. The cover_arb task must end with
exactly the covers listed in UNREACHED unreached and no other, because those
are proved unreachable by ap_wait_tight in the arb task. A time-out, an error
or an unparsed log fails. A task named with --known is a known issue: it runs
and is judged the same way, and a task that ends undecided (a time-out, or
UNKNOWN or TIMEOUT from SymbiYosys) is reported as KNOWN, not proved, without
failing the run. A known task that ends FAIL, ERROR or with an unparsed log
fails the run like any other. A known task gets its own, shorter budget
(--known-timeout), because it is expected to run to it.
"""

import argparse
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

# SymbiYosys results that decide nothing
UNDECIDED = {"UNKNOWN", "TIMEOUT"}

UNREACHED = {
    "cover_arb": {
        "u_checker.g_cover[0].cp_grant_at_bound",
        "u_checker.g_cover[2].cp_grant_at_bound",
        "u_checker.cp_grant_at_bound_three",
    },
}


def run(task, options):
    folder = Path(options.build) / task
    log_path = Path(options.build) / f"{task}.log"
    budget = options.known_timeout if task in options.known.split() else options.timeout
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            subprocess.run([options.sby, "-f", options.file, "-d", str(folder), task],
                           stdout=log, stderr=subprocess.STDOUT, timeout=budget)
        except subprocess.TimeoutExpired:
            return task, "undecided", f"time-out after {budget} s", time.monotonic() - start
    seconds = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    done = re.search(r"DONE \((\w+), rc=\d+\)", text)
    if done is None:
        return task, "fail", "no DONE line in the log", seconds
    status = done.group(1)
    unreached = set(re.findall(r"Unreached cover statement at \S+: (\S+)", text))
    expected = UNREACHED.get(task, set())
    if expected:
        if status == "FAIL" and unreached == expected:
            return task, "pass", f"{len(expected)} covers unreached as proved", seconds
        return task, "fail", f"{status}, unreached {sorted(unreached)}", seconds
    summary = re.findall(r"summary: (.*)", text)
    detail = summary[-1] if summary else ""
    if status == "PASS":
        outcome = "pass"
    elif status in UNDECIDED:
        outcome = "undecided"
    else:
        outcome = "fail"
    return task, outcome, f"{status} {detail}", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--file", default="dv/formal/engine.sby")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known", default="", help="tasks that are known not to close")
    parser.add_argument("--known-timeout", type=int, default=900)
    parser.add_argument("tasks", nargs="+")
    options = parser.parse_args()
    Path(options.build).mkdir(parents=True, exist_ok=True)

    known = set(options.known.split())
    start = time.monotonic()
    failed = 0
    unproved = 0
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run, task, options) for task in options.tasks]
        for future in as_completed(futures):
            task, outcome, detail, seconds = future.result()
            if outcome == "pass":
                verdict = "PASS"
                if task in known:
                    detail += " (a known issue that now passes)"
            elif outcome == "undecided" and task in known:
                verdict = "KNOWN"
                unproved += 1
                detail = f"not proved, known issue: {detail}"
            else:
                verdict = "FAIL"
                failed += 1
            print(f"{verdict:<5} formal {task:<14} {seconds:5.0f} s  {detail}", flush=True)
    passed_count = len(options.tasks) - failed - unproved
    print(f"{passed_count} of {len(options.tasks)} tasks passed, {unproved} known not to close, "
          f"in {time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
