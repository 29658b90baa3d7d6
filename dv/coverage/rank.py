#!/usr/bin/env python3
"""Greedy ranking of the test runs by the RTL points each adds, merged by source location."""

import argparse
import sys
from pathlib import Path

from report import read_points

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("--rtl", nargs="+", required=True)
parser.add_argument("--keep", nargs="*", default=[], help="runs taken first, such as the units")
parser.add_argument("runs", nargs="+", help="run folders with a coverage.dat")
args = parser.parse_args()

# Points hit by each run, keyed by source location so that instances and builds merge
hits = {}
for folder in args.keep + args.runs:
    data = Path(folder) / "coverage.dat"
    if not data.is_file():
        sys.exit(print(f"FAIL: {data} is missing") or 1)
    hits[folder] = {key for key, point in read_points(data).items()
                    if point["file"] in args.rtl and point["count"] > 0}
covered = set().union(*(hits[folder] for folder in args.keep))
print(f"{len(covered):6} points from the kept runs")

# Take the run that adds most until none adds anything
left = list(args.runs)
while left and max(len(hits[folder] - covered) for folder in left):
    best = max(left, key=lambda folder: len(hits[folder] - covered))
    print(f"{len(hits[best] - covered):6} added by {best}")
    covered |= hits[best]
    left.remove(best)
for folder in left:
    print(f"     0 added by {folder}")
print(f"{len(covered):6} points in all")
