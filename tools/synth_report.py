#!/usr/bin/env python3
# ============================================================================
# synth_report.py : unit cell counts and slack from synthesis
# ============================================================================
"""Print the cells of every unit, the area groups and the worst paths.

A group reads LABEL:MODULE+MODULE..:SHARE:TARGET, where SHARE divides the sum
of one instance of each module (two channels share one front-end pipeline).
Macro instances are left out of every count.
"""

import argparse
import re
import sys
from pathlib import Path

PATH_COUNT = 5


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def read_cells(path, macros):
    """Cells of each module without macro instances, and its submodules."""
    cells, children, module, in_children = {}, {}, None, False
    for line in Path(path).read_text().splitlines():
        header = re.match(r"=== (.+) ===", line.strip())
        if header:
            module = header.group(1).lstrip("\\")
            in_children = False
            if module == "design hierarchy":
                module = None
            continue
        words = line.split()
        if module is None or len(words) < 2:
            continue
        if words[-1] == "submodules" and words[0].isdigit():
            in_children = True
            children[module] = {}
        elif in_children and words[0].isdigit() and words[1] == "-" and len(words) == 3:
            children[module][words[2].lstrip("\\")] = int(words[0])
        elif words[-1] == "cells" and words[0].isdigit():
            cells[module] = cells.get(module, 0) + int(words[0])
        elif words[0].isdigit() and words[-1] in macros:
            cells[module] = cells.get(module, 0) - int(words[0])
    return cells, children


def unit_name(module):
    """The module type of a variant that synthesis split by parameters or place."""
    return re.sub(r"(__[0-9a-f]+)?(\$\w+)?$", "", module)


def instance_counts(top, children):
    """Instances of every module below the top, through every level."""
    counts = {top: 1}
    pending = [top]
    while pending:
        parent = pending.pop()
        for child, number in children.get(parent, {}).items():
            counts[child] = counts.get(child, 0) + counts[parent] * number
            pending.append(child)
    return counts


def module_cells(cells, name):
    """The largest variant of a module."""
    counts = [count for module, count in cells.items() if unit_name(module) == name]
    return max(counts) if counts else None


def read_paths(path):
    """Every path of the estimate report with its slack at the clock, worst first.

    The report gives slack against the aim of synthesis, so the share of the
    period that the aim leaves unused is added back.
    """
    text = Path(path).read_text(errors="replace")
    aim = re.search(r"of which the aim leaves ([-\d.]+) unused", text)
    if not aim:
        fail(f"no aim line in {path}")
    unused = float(aim.group(1))
    pattern = re.compile(r"^Path from (\S+) to (\S+): starts at ([-\d.]+), arrives at ([-\d.]+), "
                         r"is needed at ([-\d.]+), slack ([-\d.]+)$")
    paths = []
    for line in text.splitlines():
        if line.startswith("Path from"):
            match = pattern.match(line.strip())
            if not match:
                fail(f"unparsed path line in {path}: {line.strip()}")
            paths.append((float(match.group(6)) + unused, match.group(1), match.group(2)))
    return sorted(paths)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cells", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--estimate", required=True)
    parser.add_argument("--top", default="cm_top")
    parser.add_argument("--macro", action="append", default=[])
    parser.add_argument("--group", action="append", default=[])
    options = parser.parse_args()

    cells, children = read_cells(options.cells, set(options.macro))
    if options.top not in cells:
        fail(f"no cell count of {options.top} in {options.cells}")
    counts = instance_counts(options.top, children)

    # Units
    units = {}
    for module, number in counts.items():
        if module not in cells:
            fail(f"no cell count of {module} in {options.cells}")
        unit = units.setdefault(unit_name(module), {"instances": 0, "each": [], "total": 0})
        unit["instances"] += number
        unit["each"].append(cells[module])
        unit["total"] += number * cells[module]
    print(f"{'unit':<16} {'instances':>9} {'cells each':>14} {'cells':>8}")
    for name in sorted(units, key=lambda unit: -units[unit]["total"]):
        unit = units[name]
        low, high = min(unit["each"]), max(unit["each"])
        each = f"{low}" if low == high else f"{low}-{high}"
        label = f"{name} (own)" if name == options.top else name
        print(f"{label:<16} {unit['instances']:>9} {each:>14} {unit['total']:>8}")
    design = sum(unit["total"] for unit in units.values())
    print(f"{'design':<16} {'':>9} {'':>14} {design:>8}")
    print()

    # Area groups
    missing = False
    print(f"{'group':<10} {'modules':<28} {'cells':>8} {'share':>6} {'each':>8} {'target':>8}  result")
    for group in options.group:
        label, modules, share, target = group.split(":")
        group_counts = [module_cells(cells, module) for module in modules.split("+")]
        if None in group_counts:
            absent = [m for m, c in zip(modules.split("+"), group_counts) if c is None]
            print(f"{label:<10} {modules:<28} missing from the netlist: {' '.join(absent)}")
            missing = True
            continue
        total = sum(group_counts)
        each = total / int(share)
        result = "met" if each < int(target) else "MISSED"
        print(f"{label:<10} {modules:<28} {total:>8} {share:>6} {each:>8.0f} {target:>8}  {result}")
    print()

    # Slack and worst paths
    slack_found = False
    for line in Path(options.log).read_text(errors="replace").splitlines():
        if "[FLOW-040]" in line:
            timing = re.search(r"(met with|missed by) (\d+) ps", line)
            if not timing:
                fail(f"unparsed slack line: {line.strip()}")
            slack = int(timing.group(2)) * (1 if timing.group(1) == "met with" else -1)
            print(f"worst setup slack (estimate before placement): {slack} ps")
            slack_found = True
    if not slack_found:
        fail(f"no slack estimate in {options.log}")
    paths = read_paths(options.estimate)
    if len(paths) < PATH_COUNT:
        fail(f"{len(paths)} paths in {options.estimate}, {PATH_COUNT} expected")
    print(f"{PATH_COUNT} worst paths of the estimate, slack at the clock (at most four of each kind are listed):")
    for slack, start, end in paths[:PATH_COUNT]:
        print(f"  {slack:>9.1f} ps  {start} -> {end}")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
