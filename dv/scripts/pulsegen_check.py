#!/usr/bin/env python3
# ============================================================================
# pulsegen_check.py : correlated-source checks of the pulse generator
# ============================================================================
"""Check the pulse generator's burst and flight modes, and that with them off
every stream equals that of the generator before the burst mode was added."""

import filecmp
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GENERATOR = "dv/gen/cm_pulsegen.c"
HEADER = "dv/gen/cm_pulsegen.h"
CHECK = ROOT / "dv/scripts/pulsegen_check.c"
SEEDS = (1, 7, 12345)
SAMPLES = 60000


def fail(message):
    print(f"TEST FAILED: {message}")
    return 1


def git(*args):
    result = subprocess.run(["git", "-C", str(ROOT)] + list(args), capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"git {' '.join(args)}: {result.stderr.strip()}")
    return result.stdout


def baseline_revision():
    """The parent of the first commit whose generator has the burst mode, or
    HEAD while no commit has it yet."""
    commits = git("log", "--reverse", "--format=%H", "-S", "pg_burst_set", "--", GENERATOR).split()
    return f"{commits[0]}^" if commits else "HEAD"


def compile_check(out, sources, include, extra=()):
    compiler = os.environ.get("CC", "cc")
    command = [compiler, "-std=c99", "-O2", "-Wall", "-Wextra", "-Werror", *extra,
               "-I", str(include), "-o", str(out), str(CHECK)] + [str(s) for s in sources] + ["-lm"]
    return subprocess.run(command).returncode == 0


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out_dir.mkdir(parents=True, exist_ok=True)

    # Generator before the burst mode
    try:
        revision = baseline_revision()
        old_dir = out_dir / "baseline"
        old_dir.mkdir(exist_ok=True)
        for path in (GENERATOR, HEADER):
            (old_dir / Path(path).name).write_text(git("show", f"{revision}:{path}"))
    except (OSError, RuntimeError) as error:
        return fail(f"no baseline generator: {error}")
    print(f"baseline generator from {git('rev-parse', '--short', revision).strip()}")

    new_check = out_dir / "pulsegen_check"
    old_check = out_dir / "pulsegen_check_baseline"
    if not compile_check(new_check, [ROOT / GENERATOR, ROOT / "dv/gen/cm_pulsegen_compton.c"],
                         ROOT / "dv/gen"):
        return fail("check does not build")
    if not compile_check(old_check, [old_dir / "cm_pulsegen.c"], old_dir, ["-DPG_BASELINE"]):
        return fail("baseline check does not build")

    # Streams with the source off, byte for byte
    failures = 0
    for seed in SEEDS:
        old_file = out_dir / f"streams_{seed}_baseline.dat"
        if subprocess.run([str(old_check), "streams", str(seed), str(SAMPLES), str(old_file),
                           "off"]).returncode != 0:
            return fail(f"baseline streams of seed {seed} not written")
        for mode in ("off", "zero", "on", "flight_zero", "flight_on"):
            new_file = out_dir / f"streams_{seed}_{mode}.dat"
            if subprocess.run([str(new_check), "streams", str(seed), str(SAMPLES), str(new_file),
                               mode]).returncode != 0:
                return fail(f"streams of seed {seed} ({mode}) not written")
            same = filecmp.cmp(old_file, new_file, shallow=False)
            # Bursts and flights at 1e6 per second must show, or the compare
            # proves nothing
            good = not same if mode.endswith("on") else same
            print(f"streams seed {seed} source {mode:11s}: "
                  f"{'equal to' if same else 'differ from'} baseline  {'ok' if good else 'FAIL'}")
            failures += not good

    # Burst and flight statistics, and channel order
    for mode in ("bursts", "flights"):
        result = subprocess.run([str(new_check), mode], capture_output=True, text=True)
        sys.stdout.write(result.stdout)
        lines = result.stdout.strip().splitlines()
        if result.returncode != 0 or not lines or lines[-1] != f"{mode[:-1]} checks: 0 failures":
            failures += 1

    if failures:
        return fail(f"{failures} pulse generator checks failed")
    print("pulse generator checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
