#!/usr/bin/env python3
# ============================================================================
# header_build.py : register header built with every warning an error
# ============================================================================
"""Compile the register header test's C file with warnings as errors.

The pragmas of that file cannot turn the preprocessor's pedantic warnings
into errors, so the file is also compiled here with -Werror.
"""

import os
import subprocess
import sys
from pathlib import Path

SOURCE = "dv/tb/cm_tb_header.c"
WARNINGS = ["-Wall", "-Wextra", "-Wpedantic", "-Wconversion", "-Wsign-conversion", "-Wshadow",
            "-Wundef", "-Werror"]


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out_dir.mkdir(parents=True, exist_ok=True)
    compiler = os.environ.get("CC", "cc")
    for standard in ("c99", "c11"):
        build = [compiler, f"-std={standard}", "-O2"] + WARNINGS + \
                ["-c", SOURCE, "-o", str(out_dir / f"cm_tb_header_{standard}.o")]
        print(" ".join(build), flush=True)
        if subprocess.run(build).returncode != 0:
            print(f"TEST FAILED: the register header does not build warning-free as {standard}")
            return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
