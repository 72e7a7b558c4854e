#!/usr/bin/env python3
# ============================================================================
# check_ratios.py : ratio-node results against exact fractions
# ============================================================================
"""Recompute every ratio-node result of a ratio log with exact fractions.

Each log line reads "fi k fj c result". The result must equal
fi * 2^k >= fj * c, and also the rational form fi / fj against c / 2^k with
the sign of fj handled. An empty or unparsable log fails.
"""

import sys
from fractions import Fraction


def rational_form(fi, k, fj, c):
    bound = Fraction(c, 1 << k)
    if fj > 0:
        return Fraction(fi, fj) >= bound
    if fj < 0:
        # Dividing by a negative fj turns the comparison round
        return Fraction(fi, fj) <= bound
    return fi >= 0


def main():
    if len(sys.argv) != 2:
        print("usage: check_ratios.py RATIO_LOG", file=sys.stderr)
        return 2
    count, mismatches = 0, 0
    try:
        lines = open(sys.argv[1]).read().splitlines()
    except OSError as error:
        print(f"check_ratios: {error}", file=sys.stderr)
        return 1
    for number, line in enumerate(lines, 1):
        words = line.split()
        if not words:
            continue
        try:
            fi, k, fj, c, result = (int(word) for word in words)
        except ValueError:
            print(f"line {number}: cannot parse: {line}")
            return 1
        if not (-(1 << 20) <= fi < (1 << 20) and -(1 << 20) <= fj < (1 << 20)
                and 0 <= k <= 15 and 0 <= c <= 4095 and result in (0, 1)):
            print(f"line {number}: operand out of range: {line}")
            return 1
        product = Fraction(fi) * 2 ** k >= Fraction(fj) * c
        rational = rational_form(fi, k, fj, c)
        if product != rational:
            print(f"line {number}: the two exact forms disagree: {line}")
            return 1
        if int(product) != result:
            mismatches += 1
            print(f"line {number}: mismatch: {line} (exact {int(product)})")
        count += 1
    if count == 0:
        print("check_ratios: empty log")
        return 1
    print(f"{count} ratio nodes checked, {mismatches} mismatches")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
