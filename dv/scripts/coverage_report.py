#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : RTL line, branch and cover point report
# ============================================================================
"""Report line and branch coverage per RTL unit and the test plan's cover points.

The input is a coverage database merged by verilator_coverage. Points of every
instance and every testbench are summed per source position, so a unit's
figure says what was exercised in any of its instances.

A line is a source line inside the span of a line or branch point, and it is
hit when a point that spans it was hit. A branch is one outcome of a decision: an if or
else arm, a case item, or a side of a conditional operator. Verilator records
these as line points marked if, elsif, else or case, and as branch points.

Only files under rtl/ are counted, and of them only the generate branches that
some testbench elaborated. A unit of only instances and continuous assignments
has no point. The unit lists of make coverage are the simulation and synthesis
file lists and the unit list, so the ASAP7 RAM wrappers, which only the
synthesis list names and only their unit benches build, must have points and
meet the target. A cover point that the design cannot reach is waived in the
control file with its reason, and is reported as waived rather than hit. A
cover point of one group and name in several cover files, such as a unit bench
that samples a point of the top level at the same register reads, is one point
with the hits of all of them. The report fails when the database is missing or
unreadable, when any other unit of the unit lists or a cover group has no point
in it, when a cover group of the testbench is missing from the list, when an
exclusion or waiver has no reason, when a figure is under the target, when a
cover point was missed, and when a waived cover point was hit or is not in the
database.
"""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

BRANCH_MARKS = {"if", "elsif", "else", "case"}
COVER_FILES = ("dv/tb/cm_tb_cover.sv", "dv/tb/cm_tb_cover_tof.sv", "dv/tb/cm_tb_cover_gain.sv",
               "dv/checkers/cm_msr_checker.sv", "dv/unit/rel/tb_cm_rel.sv")
COVER_GROUPS = ("cg_class", "cg_release", "cg_node", "cg_ratio", "cg_trees", "cg_ring_wrap",
                "cg_drops", "cg_irq", "cg_timestamp", "cg_swap", "cg_disarm", "cg_multiclass",
                "cg_msr", "cg_msr_taps", "cg_tof", "cg_gain_window", "cg_gain_step", "cg_gain_refusal",
                "cg_gain_command", "cg_front")


# ============================================================================
# Database
# ============================================================================
def read_points(path):
    """Coverage points as (fields, count)."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as file:
        header = file.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage database")
        for number, line in enumerate(file, 2):
            line = line.rstrip("\n")
            if not line:
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def span_lines(text):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def source_coverage(points):
    """Per file: line counts and branch outcome counts, summed over instances."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind not in ("line", "branch"):
            continue
        position = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
        if kind == "branch" or fields.get("o") in BRANCH_MARKS:
            branches[name][position] += count
        for line in span_lines(fields["S"]) if fields.get("S") else ():
            lines[name][line] = max(lines[name][line], count)
    return lines, branches


def relative(name, root):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(root))
        except ValueError:
            return name
    return name


# ============================================================================
# Inputs
# ============================================================================
def unit_files(path):
    files = []
    for line in Path(path).read_text().splitlines():
        word = line.split("//")[0].split("#")[0].strip()
        if word.endswith(".sv"):
            files.append(word)
    return files


WHOLE_FILE = 10**9


def exclusions(path):
    """coverage_off lines and cover point waivers of a control file, each with
    the comment above it.

    A comment line reading "holds: TEXT" names the text of the first excluded
    line, so that an exclusion left behind by an edit of its file fails. A
    coverage_off line without -lines takes a whole file out of the build's line
    points. A comment line reading "waive: GROUP.POINT.BIN" waives that cover
    point with the reason above it.
    """
    found, waivers, problems, reason, holds = [], [], [], "", None
    syntax = re.compile(r'coverage_off\s+-file\s+"([^"]+)"'
                        r'(?:\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?)?\s*$')
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("// holds:"):
            holds = text.split(":", 1)[1].strip()
            continue
        if text.startswith("// waive:"):
            name = text.split(":", 1)[1].strip()
            if not reason:
                problems.append(f"{path}:{number}: waiver without a reason")
            waivers.append((name, reason))
            continue
        if text.startswith("//"):
            if waivers and waivers[-1][1] == reason and reason:
                reason = ""
            reason = (reason + " " + text.lstrip("/ ")).strip()
            continue
        if text.startswith("coverage_off"):
            match = syntax.match(text)
            if not reason:
                problems.append(f"{path}:{number}: exclusion without a reason")
            if not match:
                problems.append(f"{path}:{number}: exclusion without -file")
            elif match.group(2) is None:
                found.append((match.group(1), 1, WHOLE_FILE, None, reason))
            else:
                first = int(match.group(2))
                last = int(match.group(3) or first)
                found.append((match.group(1), first, last, holds, reason))
        reason, holds = "", None
    return found, waivers, problems


def check_holds(exclusion, names):
    pattern, first, last, holds, _ = exclusion
    if last == WHOLE_FILE:
        sources = [str(name) for folder in ("rtl", "dv") for name in Path(folder).rglob("*.sv")]
        if not any(fnmatch.fnmatch(name, pattern) for name in sources):
            return f"{pattern}: no such file"
        return None
    if holds is None:
        return None
    for name in names:
        if fnmatch.fnmatch(name, pattern):
            lines = Path(name).read_text().splitlines()
            if first > len(lines) or holds not in lines[first - 1]:
                return f"{name}:{first} no longer holds '{holds}'"
            return None
    return f"{pattern}: no such file"


def excluded(fields, found, root):
    name = relative(fields.get("f", ""), root)
    line = int(fields.get("l", 0))
    return any(fnmatch.fnmatch(name, pattern) and first <= line <= last
               for pattern, first, last, _, _ in found)


def structural(name):
    """True for a file with no procedural block and no conditional operator."""
    # Line comments are removed without re.S, which would carry them to the
    # end of the file
    text = re.sub(r"/\*.*?\*/", "", Path(name).read_text(), flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    return not re.search(r"\balways(_ff|_comb|_latch)?\b|\?", text)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data", required=True, help="merged coverage database")
    parser.add_argument("--units", nargs="+", required=True, help="file lists of the RTL")
    parser.add_argument("--exclusions", required=True, help="control file of the exclusions")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", action="store_true", help="list every missed line and branch")
    args = parser.parse_args()
    root = Path.cwd().resolve()
    failures = []

    try:
        points = read_points(args.data)
        exclusion_lines, waivers, problems = exclusions(args.exclusions)
        expected = list(dict.fromkeys(name for units in args.units for name in unit_files(units)
                                      if not name.endswith("_pkg.sv")))
    except (OSError, ValueError) as error:
        print(f"coverage_report: {error}")
        return 1
    failures += problems

    # Lines and branches per unit
    rtl_names = sorted({relative(fields.get("f", ""), root) for fields, _ in points})
    for exclusion in exclusion_lines:
        problem = check_holds(exclusion, [name for name in rtl_names if name.startswith("rtl/")]
                              + [str(name) for name in Path("rtl").rglob("*.sv")])
        if problem:
            failures.append(problem)
    kept = [(fields, count) for fields, count in points if not excluded(fields, exclusion_lines, root)]
    lines, branches = source_coverage(kept)
    lines = {relative(name, root): value for name, value in lines.items()}
    branches = {relative(name, root): value for name, value in branches.items()}
    names = sorted({name for name in list(lines) + list(branches) if name.startswith("rtl/")})
    plain = []
    for name in expected:
        if name not in lines and name not in branches:
            if Path(name).is_file() and structural(name):
                plain.append(name)
            else:
                failures.append(f"{name}: no coverage point in the database")

    print(f"{'RTL file':<28} {'lines':>18} {'branches':>18}")
    totals = [0, 0, 0, 0]
    for name in names:
        line_hit = sum(1 for count in lines.get(name, {}).values() if count > 0)
        line_total = len(lines.get(name, {}))
        branch_hit = sum(1 for count in branches.get(name, {}).values() if count > 0)
        branch_total = len(branches.get(name, {}))
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        line_pct, branch_pct = percent(line_hit, line_total), percent(branch_hit, branch_total)
        mark = ""
        if line_pct < args.target or branch_pct < args.target:
            mark = "  under target"
            failures.append(f"{name}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
                            f"target {args.target:g}%")
        print(f"{name:<28} {line_hit:>5}/{line_total:<5} {line_pct:5.1f}% "
              f"{branch_hit:>5}/{branch_total:<5} {branch_pct:5.1f}%{mark}")
    for name in plain:
        print(f"{name:<28} instances and assignments only, no line or branch point")
    if args.missed:
        for name in names:
            missed_lines = sorted(line for line, count in lines.get(name, {}).items() if count == 0)
            missed_branches = sorted(key for key, count in branches.get(name, {}).items() if count == 0)
            for line in missed_lines:
                print(f"  missed line    {name}:{line}")
            for line, column, mark in missed_branches:
                print(f"  missed branch  {name}:{line}:{column} {mark}")
    if not names:
        failures.append("no RTL file in the database")
    line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'all RTL':<28} {totals[0]:>5}/{totals[1]:<5} {line_pct:5.1f}% "
          f"{totals[2]:>5}/{totals[3]:<5} {branch_pct:5.1f}%")
    if line_pct < args.target or branch_pct < args.target:
        failures.append(f"all RTL: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
                        f"target {args.target:g}%")

    # Exclusions
    print(f"\nExclusions ({args.exclusions})")
    for pattern, first, last, _, reason in exclusion_lines:
        where = "all lines" if last == WHOLE_FILE else f"lines {first} to {last}"
        print(f"  {pattern} {where}: {reason}")
    if not exclusion_lines:
        print("  none")

    # Cover points
    bins = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        if fields.get("t") == "covergroup" and relative(fields.get("f", ""), root) in COVER_FILES:
            group, _, rest = fields.get("h", "").partition(".")
            bins[group][rest] += count
    print("\nCover points")
    waived = dict(waivers)
    seen = set()
    missed = 0
    waived_count = 0
    for group in COVER_GROUPS:
        if group not in bins:
            failures.append(f"cover group {group}: not in the database")
            continue
        for name, count in sorted(bins[group].items()):
            full = f"{group}.{name}"
            seen.add(full)
            if full in waived and count > 0:
                status = f"hit {count}, but waived as unreachable"
                failures.append(f"{full}: hit {count} times, waived as unreachable")
            elif full in waived:
                status = "waived"
                waived_count += 1
            elif count > 0:
                status = f"hit {count}"
            else:
                status = "MISSED"
                missed += 1
            print(f"  {full:<48} {status}")
    for group in sorted(set(bins) - set(COVER_GROUPS)):
        failures.append(f"cover group {group}: in the database but not in the cover point list")
    total_bins = sum(len(bins[group]) for group in COVER_GROUPS if group in bins)
    print(f"{total_bins - missed - waived_count} of {total_bins} cover points hit, "
          f"{waived_count} waived, {missed} missed")
    if missed:
        failures.append(f"{missed} cover points missed")

    print("\nWaived cover points")
    for name, reason in waivers:
        print(f"  {name}: {reason}")
        if name not in seen:
            failures.append(f"waiver {name}: no such cover point in the database")
    if not waivers:
        print("  none")

    print()
    for failure in failures:
        print(f"COVERAGE FAILED: {failure}")
    if not failures:
        print("COVERAGE PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
