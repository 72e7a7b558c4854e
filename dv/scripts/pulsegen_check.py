#!/usr/bin/env python3
# ============================================================================
# pulsegen_check.py : correlated-source checks of the pulse generator
# ============================================================================
"""Check the pulse generator's burst, flight, Compton and gain-factor modes
and its lock gain, and that with the modes off every stream equals that of
the generator before the burst mode was added, and with the Compton and gain
modes off that of the generator before they were added."""

import filecmp
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GENERATOR = "dv/gen/cm_pulsegen.c"
HEADER = "dv/gen/cm_pulsegen.h"
SOURCES = (GENERATOR, "dv/gen/cm_pulsegen_compton.c")
CHECK = ROOT / "dv/scripts/pulsegen_check.c"
CHECK_COMPTON = ROOT / "dv/scripts/pulsegen_check_compton.c"
SEEDS = (1, 7, 12345)
SAMPLES = 60000

# Modes of the streams, and whether each must equal the generator before the
# burst mode ("first") or before the Compton mode ("last") or differ from both
MODES = (
    ("off", "first"), ("zero", "first"), ("flight_zero", "first"), ("compton_zero", "first"),
    ("gain_zero", "first"), ("on", "last"), ("flight_on", "last"), ("compton_on", "differ"),
    ("gain_on", "differ"),
)


def fail(message):
    print(f"TEST FAILED: {message}")
    return 1


def git(*args):
    result = subprocess.run(["git", "-C", str(ROOT)] + list(args), capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"git {' '.join(args)}: {result.stderr.strip()}")
    return result.stdout


def baseline_revision(symbol, path):
    """The parent of the first commit that adds `symbol` to `path`, or HEAD
    while no commit has it yet."""
    commits = git("log", "--reverse", "--format=%H", "-S", symbol, "--", path).split()
    return f"{commits[0]}^" if commits else "HEAD"


def old_generator(revision, folder):
    folder.mkdir(exist_ok=True)
    for path in (GENERATOR, HEADER):
        (folder / Path(path).name).write_text(git("show", f"{revision}:{path}"))
    print(f"generator from {git('rev-parse', '--short', revision).strip()} in {folder.name}")


def compile_check(out, sources, include, extra=()):
    compiler = os.environ.get("CC", "cc")
    command = [compiler, "-std=c99", "-O2", "-Wall", "-Wextra", "-Werror", *extra,
               "-I", str(include), "-o", str(out)] + [str(s) for s in sources] + ["-lm"]
    return subprocess.run(command).returncode == 0


def write_streams(program, seed, path, mode):
    return subprocess.run([str(program), "streams", str(seed), str(SAMPLES), str(path),
                           mode]).returncode == 0


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out_dir.mkdir(parents=True, exist_ok=True)

    # Generators before the burst mode and before the Compton mode
    first_dir = out_dir / "baseline"
    last_dir = out_dir / "before_compton"
    try:
        old_generator(baseline_revision("pg_burst_set", GENERATOR), first_dir)
        old_generator(baseline_revision("pg_gain_ramp", HEADER), last_dir)
    except (OSError, RuntimeError) as error:
        return fail(f"no baseline generator: {error}")

    new_check = out_dir / "pulsegen_check"
    first_check = out_dir / "pulsegen_check_baseline"
    last_check = out_dir / "pulsegen_check_before_compton"
    if not compile_check(new_check, [CHECK, CHECK_COMPTON] + [ROOT / s for s in SOURCES],
                         ROOT / "dv/gen"):
        return fail("check does not build")
    if not compile_check(first_check, [CHECK, first_dir / "cm_pulsegen.c"], first_dir,
                         ["-DPG_BASELINE"]):
        return fail("baseline check does not build")
    if not compile_check(last_check, [CHECK, last_dir / "cm_pulsegen.c"], last_dir,
                         ["-DPG_NO_COMPTON"]):
        return fail("check of the generator before the Compton mode does not build")

    # Streams byte for byte
    failures = 0
    for seed in SEEDS:
        first_file = out_dir / f"streams_{seed}_baseline.dat"
        if not write_streams(first_check, seed, first_file, "off"):
            return fail(f"baseline streams of seed {seed} not written")
        for mode, reference in MODES:
            new_file = out_dir / f"streams_{seed}_{mode}.dat"
            if not write_streams(new_check, seed, new_file, mode):
                return fail(f"streams of seed {seed} ({mode}) not written")
            last_file = first_file
            if mode in ("on", "flight_on"):
                last_file = out_dir / f"streams_{seed}_{mode}_before_compton.dat"
                if not write_streams(last_check, seed, last_file, mode):
                    return fail(f"streams of seed {seed} ({mode}) before the Compton mode "
                                "not written")
            same_first = filecmp.cmp(first_file, new_file, shallow=False)
            same_last = filecmp.cmp(last_file, new_file, shallow=False)

            # A mode on at 1e6 per second, or a Compton or gain change, must
            # show, or the compare proves nothing
            if reference == "first":
                good, seen = same_first, "equal to" if same_first else "differ from"
                against = "baseline"
            elif reference == "last":
                good = same_last and not same_first
                seen = "equal to" if same_last else "differ from"
                against = "generator before the Compton mode"
            else:
                good, seen = not same_first, "equal to" if same_first else "differ from"
                against = "baseline"
            print(f"streams seed {seed} mode {mode:12s}: {seen} {against}  "
                  f"{'ok' if good else 'FAIL'}")
            failures += not good

    # Statistics of the modes, and channel order
    for mode in ("bursts", "flights", "compton"):
        result = subprocess.run([str(new_check), mode], capture_output=True, text=True)
        sys.stdout.write(result.stdout)
        lines = result.stdout.strip().splitlines()
        name = mode[:-1] if mode.endswith("s") else mode
        if result.returncode != 0 or not lines or lines[-1] != f"{name} checks: 0 failures":
            failures += 1

    if failures:
        return fail(f"{failures} pulse generator checks failed")
    print("pulse generator checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
