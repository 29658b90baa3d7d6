#!/usr/bin/env python3
"""Greedy ranking of the test runs by the RTL points each adds, merged by source location."""

import argparse
import sys
from pathlib import Path

from report import read_points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--keep", nargs="*", default=[], help="runs taken first, such as the units")
    parser.add_argument("runs", nargs="+", help="run folders with a coverage.dat")
    args = parser.parse_args()

    # Points hit by each run, keyed by source location so that instances and builds merge
    rtl = set(args.rtl)
    hits = {}
    for folder in args.keep + args.runs:
        data = Path(folder) / "coverage.dat"
        if not data.is_file():
            print(f"FAIL: {data} is missing")
            return 1
        hits[folder] = {key for key, point in read_points(data).items()
                        if point.file in rtl and point.count > 0}

    covered = set().union(*(hits[folder] for folder in args.keep))
    print(f"{len(covered):6} points from the kept runs")

    # Take the run that adds most until none adds anything
    left = list(args.runs)
    while left:
        best = max(left, key=lambda folder: len(hits[folder] - covered))
        added = len(hits[best] - covered)
        if added == 0:
            break
        covered |= hits[best]
        left.remove(best)
        print(f"{added:6} added by {best}")
    for folder in left:
        print(f"     0 added by {folder}")
    print(f"{len(covered):6} points in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
