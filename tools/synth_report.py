#!/usr/bin/env python3
# ============================================================================
# synth_report.py : unit cell counts and slack from synthesis
# ============================================================================
"""Print the cells of kept units against their targets, macros excluded.

A group reads LABEL:MODULE+MODULE..:SHARE:TARGET, where SHARE divides the sum
of one instance of each module (two channels share one front-end pipeline).
"""

import argparse
import re
import sys
from pathlib import Path


def read_cells(path, macros):
    """Cells of each module of the report, without macro instances."""
    cells, module = {}, None
    for line in Path(path).read_text().splitlines():
        header = re.match(r"=== (\S+) ===", line.strip())
        if header:
            module = header.group(1).lstrip("\\")
            continue
        words = line.split()
        if module is None or len(words) < 3:
            continue
        if words[-1] == "cells" and words[0].isdigit():
            cells[module] = cells.get(module, 0) + int(words[0])
        elif words[0].isdigit() and words[-1] in macros:
            cells[module] = cells.get(module, 0) - int(words[0])
    return cells


def module_cells(cells, name):
    """The largest variant of a module that synthesis may have split by parameters."""
    pattern = re.compile(rf"{re.escape(name)}(__[0-9a-f]+)?(\$\w+)?")
    counts = [count for module, count in cells.items() if pattern.fullmatch(module)]
    return max(counts) if counts else None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cells", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--macro", action="append", default=[])
    parser.add_argument("--group", action="append", default=[])
    options = parser.parse_args()

    cells = read_cells(options.cells, set(options.macro))
    missing = False
    print(f"{'unit':<10} {'modules':<28} {'cells':>8} {'share':>6} {'each':>8} {'target':>8}  result")
    for group in options.group:
        label, modules, share, target = group.split(":")
        counts = [module_cells(cells, module) for module in modules.split("+")]
        if None in counts:
            absent = [m for m, c in zip(modules.split("+"), counts) if c is None]
            print(f"{label:<10} {modules:<28} missing from the netlist: {' '.join(absent)}")
            missing = True
            continue
        total = sum(counts)
        each = total / int(share)
        result = "met" if each < int(target) else "MISSED"
        print(f"{label:<10} {modules:<28} {total:>8} {share:>6} {each:>8.0f} {target:>8}  {result}")

    for line in Path(options.log).read_text(errors="replace").splitlines():
        if "[FLOW-040]" in line:
            timing = re.search(r"(met with|missed by) (\d+) ps", line)
            if timing:
                slack = int(timing.group(2)) * (1 if timing.group(1) == "met with" else -1)
                print(f"worst setup slack (estimate before placement): {slack} ps")
            else:
                print(line.strip())
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
