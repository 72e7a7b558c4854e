#!/usr/bin/env python3
# ============================================================================
# layout_report.py : per-block summary of the layout reports
# ============================================================================
"""Print cells, area, slack per corner, unrouted nets and DRC of each block.

Each argument is a block folder of make pnr, named after its top module. A
block passes with every net routed, no DRC violation and no negative slack.
A missing report, metric or section fails the block.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    return json.loads(path.read_text())


def metric(metrics, name, source):
    if name not in metrics:
        raise ReportError(f"no {name} in {source}")
    return metrics[name]


def read_corners(path):
    """Worst slack per corner and check, and the unrouted net count."""
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    slack, section, unrouted = {}, None, None
    for line in path.read_text().splitlines():
        header = re.fullmatch(r"corner (\w+) (setup|hold)", line.strip())
        if header:
            section = (header.group(1), header.group(2))
            slack.setdefault(section, None)
            continue
        total = re.fullmatch(r"unrouted nets (\d+)", line.strip())
        if total:
            unrouted = int(total.group(1))
            continue
        row = re.search(r"\s(-?\d+\.\d+)\s+\((MET|VIOLATED)\)\s*$", line)
        if row and section is not None:
            value = float(row.group(1))
            if slack[section] is None or value < slack[section]:
                slack[section] = value
    for corner in CORNERS:
        for check in CHECKS:
            if slack.get((corner, check)) is None:
                raise ReportError(f"no {check} paths of corner {corner} in {path.name}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {path.name}")
    return slack, unrouted


def read_block(folder):
    block = folder.name
    base = Path("asap7") / block / "base"
    final = read_json(folder / "logs" / base / "6_report.json")
    route = read_json(folder / "logs" / base / "5_2_route.json")
    if not (folder / "reports" / base / "5_route_drc.rpt").is_file():
        raise ReportError("missing 5_route_drc.rpt")
    slack, unrouted = read_corners(folder / "reports" / base / "6_corners.rpt")
    return {
        "cells": int(metric(final, "finish__design__instance__count__stdcell", "6_report.json")),
        "macros": int(metric(final, "finish__design__instance__count__macros", "6_report.json")),
        "area": float(metric(final, "finish__design__instance__area", "6_report.json")),
        "util": 100.0 * float(metric(final, "finish__design__instance__utilization", "6_report.json")),
        "slack": slack,
        "unrouted": unrouted,
        "drc": int(metric(route, "detailedroute__route__drc_errors", "5_2_route.json")),
    }


def main():
    columns = ["block", "cells", "macros", "area um2", "util %"]
    columns += [f"{check} {corner}" for corner in CORNERS for check in CHECKS]
    columns += ["unrouted", "drc", "result"]
    print("  ".join(f"{name:>10}" for name in columns))
    status = 0
    for argument in sys.argv[1:]:
        folder = Path(argument)
        try:
            block = read_block(folder)
        except (ReportError, ValueError, OSError) as error:
            print(f"{folder.name:>10}  FAIL  {error}")
            status = 1
            continue
        slacks = [block["slack"][(corner, check)] for corner in CORNERS for check in CHECKS]
        passed = block["unrouted"] == 0 and block["drc"] == 0 and min(slacks) >= 0.0
        status |= 0 if passed else 1
        fields = [folder.name, block["cells"], block["macros"], f"{block['area']:.1f}", f"{block['util']:.1f}"]
        fields += [f"{value:.1f}" for value in slacks]
        fields += [block["unrouted"], block["drc"], "pass" if passed else "FAIL"]
        print("  ".join(f"{field:>10}" for field in fields))
    return status


if __name__ == "__main__":
    sys.exit(main())
