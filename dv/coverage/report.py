#!/usr/bin/env python3
"""Line and branch coverage of the RTL files, with exclusions and the testbench cover points."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0
BRANCH_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
KNOWN_ARMS = BRANCH_ARMS | {"block"}


class Point:
    def __init__(self, fields, count):
        self.file = fields.get("f", "")
        self.line = int(fields.get("l", "0"))
        self.column = fields.get("n", "")
        self.kind = fields.get("t", "")
        self.arm = fields.get("o", "")
        self.span = parse_span(fields.get("S", ""))
        if not self.span and self.kind == "line":
            self.span = {self.line}
        self.count = count

    def key(self):
        return (self.file, self.line, self.column, self.kind, self.arm)


def parse_span(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    """Merged points, one per source location and arm, summed over instances."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, raw in enumerate(data, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", raw)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            point = Point(fields, int(match.group(2)))
            if point.key() in points:
                points[point.key()].count += point.count
            else:
                points[point.key()] = point
    return list(points.values())


def is_branch(point):
    return point.arm in BRANCH_ARMS


def function_body(text, name):
    """Lines from a function's header to its endfunction, numbered from 1."""
    header = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*[;(]")
    for start, line in enumerate(text, 1):
        if header.search(line):
            for end in range(start, len(text) + 1):
                if re.match(r"\s*endfunction\b", text[end - 1]):
                    return range(start, end + 1)
    return range(0)


class Exclusion:
    def __init__(self, origin, file, where, reason):
        self.origin = origin
        self.file = file
        self.reason = reason
        self.arm = None
        self.pattern = None
        self.lines = None
        self.matched = 0
        self.hit = 0

        self.function = None
        where, _, arm = where.partition(" arm=")
        self.arm = arm.strip() or None
        where = where.strip()
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            self.pattern = re.compile(where[1:-1])
        elif where.startswith("function "):
            self.function = where.split()[1]
        else:
            low, _, high = where.partition("-")
            self.lines = range(int(low), int(high or low) + 1)

    def applies(self, point, source):
        if point.file != self.file:
            return False
        if self.arm and point.arm != self.arm:
            return False
        if self.lines is not None:
            return point.line in self.lines
        text = source.get(point.file, [])
        if self.function:
            return point.line in function_body(text, self.function)
        return 0 < point.line <= len(text) and bool(self.pattern.search(text[point.line - 1]))


def read_exclusions(path, problems):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        origin = f"{path}:{number}"
        if len(parts) != 3 or not all(parts):
            problems.append(f"{origin}: needs file | lines, /pattern/ or function name | reason")
            continue
        try:
            exclusions.append(Exclusion(origin, *parts))
        except (ValueError, re.error) as error:
            problems.append(f"{origin}: {error}")
    return exclusions


def read_cover_shapes(path, problems):
    """Each shape is a cover line with N for every count and * for a word, and the names of the counts."""
    shapes = []
    for number, raw in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        level, _, rest = text.partition(" ")
        shape, _, names = rest.partition(" = ")
        names = [name.strip() for name in names.split(",")]
        regex = re.escape(shape.strip()).replace(r"\*", r"\w+").replace("N", r"(\d+)")
        if level not in ("required", "counted") or regex.count(r"(\d+)") != len(names):
            problems.append(f"{path}:{number}: shape and names do not agree")
            continue
        shapes.append((re.compile(regex), names, level == "required"))
    return shapes


def run_verdict(kind, run):
    """Pass or the reason for a failure, by the rules of unit-% and top-run-%."""
    status_file = run / "status"
    log_file = run / "run.log"
    if not status_file.is_file() or not log_file.is_file():
        return "not run"
    status = status_file.read_text().strip()
    log = log_file.read_text(errors="replace").splitlines()
    if any("Assertion failed in" in line for line in log):
        return "assertion failed"
    if status != "0":
        return f"exit status {status}"
    if kind == "unit":
        passed = any(line.startswith("TEST PASSED") for line in log)
    else:
        lines = [line for line in log if not line.startswith("- ")]
        passed = bool(lines) and lines[-1] == "TEST PASSED"
    if not passed:
        return "no TEST PASSED line"
    data = run / "coverage.dat"
    if not data.is_file() or data.stat().st_size == 0:
        return "no coverage data"
    return "pass"


def build_figures(folder):
    """Wall time in seconds and peak memory in kB of the largest process, from time -v."""
    text = (folder / "build.time").read_text(errors="replace")
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not wall or not memory or not status:
        raise ValueError(f"{folder}/build.time: no wall time, peak memory or exit status")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(memory.group(1)), int(status.group(1))


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def shown(covered, total):
    return f"{percent(covered, total):.1f}" if total else "-"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--unit-runs", nargs="*", default=[])
    parser.add_argument("--top-runs", nargs="*", default=[], help="build:folder")
    parser.add_argument("--builds", nargs="*", default=[], help="folders with a build.time")
    parser.add_argument("--elapsed", nargs=2, metavar=("START", "END"))
    parser.add_argument("--holes", type=int, default=12, help="uncovered points listed per file")
    parser.add_argument("--out")
    args = parser.parse_args()

    output = []

    def say(text=""):
        output.append(text)
        print(text)

    problems = []

    # Runs
    say("Runs")
    runs = [("unit", "unit", Path(folder)) for folder in args.unit_runs]
    for item in args.top_runs:
        build, _, folder = item.partition(":")
        runs.append(("top", build, Path(folder)))
    for kind, build, run in runs:
        verdict = run_verdict(kind, run)
        say(f"  {verdict:20} {kind} {build:4} {run.name}")
        if verdict != "pass":
            problems.append(f"run {run.name}: {verdict}")

    # Coverage points and exclusions
    if not Path(args.merged).is_file():
        problems.append(f"{args.merged} is missing")
        points = []
    else:
        try:
            points = read_points(args.merged)
        except ValueError as error:
            problems.append(str(error))
            points = []
    rtl = sorted(args.rtl)
    source = {name: Path(name).read_text(errors="replace").splitlines() for name in rtl}
    exclusions = read_exclusions(args.exclusions, problems)
    for exclusion in exclusions:
        if exclusion.file not in source:
            problems.append(f"{exclusion.origin}: {exclusion.file} is not an RTL file")

    # Files compiled into some run, from Verilator's dependency list of each binary
    compiled = set()
    for kind, build, run in runs:
        obj = run / "obj" if kind == "unit" else run.parent / "obj"
        for depend in obj.glob("*__ver.d"):
            compiled.update(depend.read_text().split())

    kept = defaultdict(list)
    excluded = defaultdict(int)
    for point in points:
        if point.file not in source:
            continue
        if point.kind not in ("line", "branch") or point.arm not in KNOWN_ARMS:
            problems.append(f"{point.file}:{point.line}: unknown point {point.kind} {point.arm}")
            continue
        rule = next((item for item in exclusions if item.applies(point, source)), None)
        if rule:
            rule.matched += 1
            rule.hit += point.count > 0
            excluded[point.file] += 1
        else:
            kept[point.file].append(point)
    for exclusion in exclusions:
        if exclusion.matched == 0:
            problems.append(f"{exclusion.origin}: matches no coverage point")

    # Per-file table
    say()
    say(f"{'File':28} {'Lines':>11} {'%':>6} {'Branches':>11} {'%':>6} {'Excl':>5}")
    totals = [0, 0, 0, 0]
    holes = {}
    for name in rtl:
        if name not in kept and name not in excluded:
            if name in compiled:
                say(f"{name:28} {'no coverage points':>18}")
            else:
                problems.append(f"{name}: not compiled into any run")
                say(f"{name:28} {'no data':>11}")
            continue
        line_hit = defaultdict(bool)
        for point in kept[name]:
            for line in point.span:
                line_hit[line] |= point.count > 0
        branches = [point for point in kept[name] if is_branch(point)]
        figures = (
            sum(line_hit.values()),
            len(line_hit),
            sum(point.count > 0 for point in branches),
            len(branches),
        )
        totals = [total + figure for total, figure in zip(totals, figures)]
        line_percent = percent(figures[0], figures[1])
        branch_percent = percent(figures[2], figures[3])
        say(
            f"{name:28} {figures[0]:>5}/{figures[1]:<5} {shown(figures[0], figures[1]):>6} "
            f"{figures[2]:>5}/{figures[3]:<5} {shown(figures[2], figures[3]):>6} {excluded[name]:>5}"
        )
        if line_percent < LIMIT or branch_percent < LIMIT:
            holes[name] = sorted(
                (point for point in kept[name] if point.count == 0), key=lambda point: point.line
            )
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    say(
        f"{'Total':28} {totals[0]:>5}/{totals[1]:<5} {line_total:6.1f} "
        f"{totals[2]:>5}/{totals[3]:<5} {branch_total:6.1f} {sum(excluded.values()):>5}"
    )
    if line_total < LIMIT:
        problems.append(f"line coverage {line_total:.1f}% is below {LIMIT:.0f}%")
    if branch_total < LIMIT:
        problems.append(f"branch coverage {branch_total:.1f}% is below {LIMIT:.0f}%")

    # Exclusions
    say()
    say("Exclusions (points matched, of them hit)")
    for exclusion in exclusions:
        say(f"  {exclusion.origin}: {exclusion.matched}, {exclusion.hit}: {exclusion.reason}")

    # Holes
    say()
    say(f"Files under {LIMIT:.0f}%, uncovered points")
    for name, missed in holes.items():
        say(f"  {name}: {len(missed)} points")
        for point in missed[: args.holes]:
            text = source[name][point.line - 1].strip() if point.line <= len(source[name]) else ""
            say(f"    {point.line:5} {point.arm:10} {text[:80]}")
        if len(missed) > args.holes:
            say(f"    ... {len(missed) - args.holes} more")

    # Cover points of the top-level runs, per build
    say()
    say("Cover points (top-level runs, per build)")
    shapes = read_cover_shapes(args.cover_points, problems)
    builds = sorted({build for kind, build, run in runs if kind == "top"})
    if not builds:
        problems.append("no top-level run, so no cover point was counted")
    counts = {build: defaultdict(int) for build in builds}
    required = []
    for regex, names, needed in shapes:
        for name in names:
            if needed and name not in required:
                required.append(name)
    for kind, build, run in runs:
        log_file = run / "run.log"
        if kind != "top" or not log_file.is_file():
            continue
        for line in log_file.read_text(errors="replace").splitlines():
            if not line.startswith("cover:"):
                continue
            for regex, names, needed in shapes:
                match = regex.fullmatch(line.strip())
                if match:
                    for name, value in zip(names, match.groups()):
                        counts[build][name] += int(value)
                    break
            else:
                problems.append(f"{run.name}: unparsed cover line: {line.strip()}")
    names = required + sorted({name for build in builds for name in counts[build]} - set(required))
    say(f"  {'Cover point':46}" + "".join(f"{build:>10}" for build in builds))
    for name in names:
        mark = "" if name in required else " (counted only)"
        say(f"  {name + mark:46}" + "".join(f"{counts[build][name]:>10}" for build in builds))
        for build in builds:
            if name in required and counts[build][name] == 0:
                problems.append(f"cover point {name} not hit in the {build} build")

    # Builds
    if args.builds:
        say()
        say(f"{'Build':36} {'Minutes':>8} {'Peak GiB':>8}")
    for folder in map(Path, args.builds):
        try:
            seconds, memory, status = build_figures(folder)
        except (OSError, ValueError) as error:
            problems.append(f"build {folder}: {error}")
            continue
        say(f"{str(folder):36} {seconds / 60:8.1f} {memory / 1024 / 1024:8.2f}")
        if status != 0:
            problems.append(f"build {folder}: exit status {status}")

    if args.elapsed:
        start, end = (int(Path(name).read_text()) for name in args.elapsed)
        say()
        say(f"Build and run time: {(end - start) / 60:.1f} minutes")

    say()
    for problem in problems:
        say(f"FAIL: {problem}")
    say("COVERAGE FAILED" if problems else "COVERAGE PASSED")
    if args.out:
        Path(args.out).write_text("\n".join(output) + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
