#!/usr/bin/env python3
# ============================================================================
# model_selftest.py : build and run the reference model's self-test
# ============================================================================
"""Compile the model's directed self-test with the C compiler and run it."""

import os
import subprocess
import sys
from pathlib import Path

SOURCES = ["dv/model/cm_model_selftest.c", "dv/model/cm_model_selftest_engine.c",
           "dv/model/cm_model_selftest_tree.c", "dv/model/cm_model_selftest_msr.c",
           "dv/model/cm_model_selftest_tof.c", "dv/model/cm_model_selftest_gain.c",
           "dv/model/cm_model_selftest_wave.c",
           "dv/model/cm_model_selftest_front.c"]
MODEL_LIST = "dv/model/model.f"


def model_sources():
    """C sources of the reference model, from its file list."""
    words = []
    for line in Path(MODEL_LIST).read_text().splitlines():
        words += line.split("//", 1)[0].split()
    return words


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out_dir.mkdir(parents=True, exist_ok=True)
    program = out_dir / "cm_model_selftest"
    compiler = os.environ.get("CC", "cc")
    sources = SOURCES + model_sources()
    build = [compiler, "-std=c99", "-O2", "-Wall", "-Wextra", "-Werror", "-o", str(program)] + sources + ["-lm"]
    if subprocess.run(build).returncode != 0:
        print("TEST FAILED: self-test does not build")
        return 1
    result = subprocess.run([str(program)], capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    lines = result.stdout.strip().splitlines()
    if result.returncode != 0 or not lines or not lines[-1].endswith(" 0 failures"):
        print("TEST FAILED: self-test reports failures")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
