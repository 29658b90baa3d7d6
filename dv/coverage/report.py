#!/usr/bin/env python3
"""Line, branch and cover point report of the coverage data left by make test."""

import argparse
import copy
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0
GROUPS = ("unit", "lp", "dp")
BRANCH_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
SECTIONS = ("Runs", "Files", "Uncovered points", "Exclusions", "Cover points", "Assertion covers")


class Point:
    def __init__(self, fields, count):
        self.file = fields.get("f", "")
        self.line = int(fields.get("l", "0"))
        self.kind = fields.get("t", "")
        self.arm = fields.get("o", "")
        self.key = (self.file, self.line, fields.get("n", ""), self.kind, self.arm)
        self.span = set()
        for part in filter(None, fields.get("S", "").split(",")):
            low, _, high = part.partition("-")
            self.span.update(range(int(low), int(high or low) + 1))
        if self.kind == "line" and not self.span:
            self.span = {self.line}
        self.count = count


def read_points(path):
    """Points of one data file, summed over instances."""
    points = {}
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01") if item)
        point = Point(fields, int(match.group(2)))
        if point.key in points:
            points[point.key].count += point.count
        else:
            points[point.key] = point
    return points


def merge(tool, files, out):
    """One group's data files merged by verilator_coverage."""
    done = subprocess.run([tool, "--write", str(out)] + [str(name) for name in files],
                          capture_output=True, text=True)
    if done.returncode != 0 or not out.is_file():
        raise ValueError(f"{tool} --write {out.name} failed: {done.stderr.strip()[:200]}")
    return read_points(out)


class Exclusion:
    def __init__(self, origin, file, where, reason):
        self.origin, self.file, self.reason = origin, file, reason
        where, _, arm = where.partition(" arm=")
        self.arm = arm.strip() or None
        self.where = where.strip()
        self.matched = self.hit = 0

    def lines(self, text):
        if self.where.startswith("function "):
            name = re.escape(self.where.split()[1])
            start = next((n for n, line in enumerate(text, 1)
                          if re.search(rf"^\s*function\b.*\b{name}\s*[;(]", line)), None)
            if start is None:
                return set()
            end = next((n for n in range(start, len(text) + 1)
                        if re.match(r"\s*endfunction\b", text[n - 1])), start)
            return set(range(start, end + 1))
        if self.where.startswith("/") and self.where.endswith("/"):
            pattern = re.compile(self.where[1:-1])
            return {n for n, line in enumerate(text, 1) if pattern.search(line)}
        low, _, high = self.where.partition("-")
        return set(range(int(low), int(high or low) + 1))

    def applies(self, point):
        return (point.file == self.file and (not self.arm or point.arm == self.arm)
                and point.line in self.region)


def table_lines(path, fields):
    """Lines of a rule file without comments, split at |, with their origin."""
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if raw.strip() and not raw.lstrip().startswith("#"):
            parts = [part.strip() for part in raw.split("|")]
            yield f"{path}:{number}", parts if len(parts) == fields and all(parts) else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", nargs="+", required=True, help="group:folder, group unit, lp or dp")
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known-failures", required=True)
    parser.add_argument("--lp-top-off", required=True, help=".vlt that leaves files out of the LP top")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--dir", required=True, help="folder for the merged data")
    parser.add_argument("--holes", type=int, default=12)
    args = parser.parse_args()

    output, problems, misses, shown = [], [], [], defaultdict(int)
    section = [None]

    def say(text="", row=True):
        output.append(text)
        print(text)
        if row and section[0]:
            shown[section[0]] += 1

    def head(name):
        section[0] = None
        say()
        say(name)
        section[0] = name

    # Runs and their data files
    head("Runs")
    known = {line.strip() for line in Path(args.known_failures).read_text().splitlines()
             if line.strip() and not line.startswith("#")}
    runs = defaultdict(list)
    for item in args.runs:
        group, _, folder = item.partition(":")
        if group not in GROUPS:
            problems.append(f"run {item}: unknown group")
            continue
        runs[group].append(Path(folder))
    data = defaultdict(list)
    for group in GROUPS:
        missing = []
        for run in runs[group]:
            name = ("unit-" if group == "unit" else "top-run-") + run.name
            obj = run / "obj" if group == "unit" else run.parent / "obj"
            built = max((binary.stat().st_mtime for binary in obj.glob("*tb_*")
                         if binary.is_file() and os.access(binary, os.X_OK)), default=0)
            if (run / "coverage.dat").is_file() and (run / "coverage.dat").stat().st_mtime < built:
                problems.append(f"{name}: coverage data older than its binary")
            elif (run / "coverage.dat").is_file():
                data[group].append(run / "coverage.dat")
            elif name in known:
                say(f"  {name}: known failure without coverage data")
            else:
                missing.append(name)
        say(f"  {group:5} {len(data[group]):3} of {len(runs[group]):3} runs with coverage data")
        problems += [f"{name}: no coverage data" for name in missing]

    points = {}
    Path(args.dir).mkdir(parents=True, exist_ok=True)
    for group in GROUPS:
        try:
            points[group] = merge(args.tool, data[group], Path(args.dir) / f"{group}.dat") \
                if data[group] else {}
        except ValueError as error:
            problems.append(str(error))
            points[group] = {}
        if not points[group]:
            problems.append(f"no coverage data from the {group} runs")

    # Design points by location, summed over the groups
    source = {name: Path(name).read_text(errors="replace").splitlines() for name in sorted(args.rtl)}
    merged, counted_by, asserts = {}, defaultdict(set), defaultdict(dict)
    for group in GROUPS:
        for point in points[group].values():
            if point.kind == "user":
                asserts[(Path(point.file).name, point.arm)][group] = point.count
                continue
            if point.file not in source:
                continue
            if point.kind not in ("line", "branch") or point.arm not in BRANCH_ARMS | {"block"}:
                problems.append(f"{point.file}:{point.line}: unknown point {point.kind} {point.arm}")
                continue
            counted_by[point.file].add(group)
            if point.key in merged:
                merged[point.key].count += point.count
            else:
                merged[point.key] = copy.copy(point)

    exclusions = []
    for origin, parts in table_lines(args.exclusions, 3):
        if parts is None or parts[0] not in source:
            problems.append(f"{origin}: needs an RTL file | region | reason")
        else:
            rule = Exclusion(origin, *parts)
            try:
                rule.region = rule.lines(source[rule.file])
                exclusions.append(rule)
            except (ValueError, re.error) as error:
                problems.append(f"{origin}: {error}")
    kept, excluded = defaultdict(list), defaultdict(int)
    for point in merged.values():
        rule = next((rule for rule in exclusions if rule.applies(point)), None)
        if rule:
            rule.matched += 1
            rule.hit += point.count > 0
            excluded[point.file] += 1
        else:
            kept[point.file].append(point)

    # Files built into some run, from Verilator's dependency lists
    compiled = set()
    for group in GROUPS:
        for run in runs[group]:
            for depend in (run / "obj" if group == "unit" else run.parent / "obj").glob("*__ver.d"):
                compiled.update(depend.read_text().split())
    lp_off = set(re.findall(r'coverage_off\s+-file\s+"([^"]+)"', Path(args.lp_top_off).read_text()))

    # Per-file figures
    head("Files")
    say(f"  {'File':26} {'Lines':>9} {'%':>5} {'Branches':>9} {'%':>5} {'Excl':>4}  Counted by")
    holes = {}
    for name in source:
        groups = " ".join(group for group in GROUPS if group in counted_by[name])
        if name in lp_off and "lp" in runs and runs["lp"]:
            groups += " (LP top uninstrumented)"
        if name not in kept and not excluded[name]:
            if name in compiled:
                say(f"  {name[4:]:26} {'no coverage points':>22}")
            else:
                say(f"  {name[4:]:26} {'not compiled':>22}")
                problems.append(f"{name}: not compiled into any run")
            continue
        lines = defaultdict(bool)
        for point in kept[name]:
            for line in point.span:
                lines[line] |= point.count > 0
        branches = [point for point in kept[name] if point.kind == "branch"]
        figures = []
        for hit, total in ((sum(lines.values()), len(lines)),
                           (sum(point.count > 0 for point in branches), len(branches))):
            value = 100.0 * hit / total if total else 100.0
            figures.append(f"{f'{hit}/{total}':>9} {f'{value:.1f}' if total else '-':>5}")
            if value < LIMIT:
                misses.append(f"{name}: {hit} of {total} {'lines' if len(figures) == 1 else 'branches'}"
                                f" ({value:.1f}%) is below {LIMIT:.0f}%")
        say(f"  {name[4:]:26} {figures[0]} {figures[1]} {excluded[name]:>4}  {groups}")
        holes[name] = sorted((point for point in kept[name] if point.count == 0),
                             key=lambda point: point.line)

    head("Uncovered points")
    for name, missed in holes.items():
        for point in missed[:args.holes]:
            say(f"  {name}:{point.line} {point.arm:9} {source[name][point.line - 1].strip()[:60]}")
        if len(missed) > args.holes:
            say(f"  {name}: {len(missed) - args.holes} more")
    if not any(holes.values()):
        say("  none")

    head("Exclusions (points, of them hit)")
    section[0] = "Exclusions"
    for rule in exclusions:
        say(f"  {rule.origin}: {rule.matched}, {rule.hit}: {rule.reason}")
        if rule.matched == 0 or rule.hit:
            problems.append(f"{rule.origin}: matches {rule.matched} points, of them {rule.hit} hit")

    # Cover lines of the top-level testbench, summed per build
    shapes, waived = [], {}
    for origin, parts in table_lines(args.cover_points, 2):
        shape = parts[0].split() if parts else []
        if parts and shape[0] == "cover:":
            names = [name.strip() for name in parts[1].split(",")]
            pattern = re.escape(parts[0]).replace(r"\*", r"\w+").replace("N", r"(\d+)")
            if pattern.count(r"(\d+)") == len(names):
                shapes.append((re.compile(pattern), names))
                continue
        elif parts and shape[0] == "zero" and len(shape) >= 3:
            waived[(" ".join(shape[2:]), shape[1])] = parts[1]
            continue
        problems.append(f"{origin}: needs 'cover: SHAPE | names' or 'zero BUILD NAME | reason'")
    counts = {group: defaultdict(int) for group in ("lp", "dp")}
    for group in counts:
        for run in runs[group]:
            log = run / "run.log"
            for line in log.read_text(errors="replace").splitlines() if log.is_file() else []:
                if not line.startswith("cover:"):
                    continue
                match = next((found for pattern, names in shapes
                              for found in [pattern.fullmatch(line.strip())] if found), None)
                if not match:
                    problems.append(f"{run.name}: unparsed cover line: {line.strip()}")
                    continue
                names = next(names for pattern, names in shapes if pattern is match.re)
                for name, value in zip(names, match.groups()):
                    counts[group][name] += int(value)

    head("Cover points")
    say(f"  {'Testbench count':48} {'LP':>8} {'DP':>8}")
    for name in (name for pattern, names in shapes for name in names):
        notes = []
        for group in counts:
            reason = waived.get((name, group))
            if counts[group][name] == 0 and reason:
                notes.append(f"{group.upper()} zero: {reason}")
            elif counts[group][name] == 0:
                misses.append(f"cover point {name} not hit in the {group.upper()} build")
        say(f"  {name:48} {counts['lp'][name]:>8} {counts['dp'][name]:>8}  {'; '.join(notes)}")
    for name, group in waived:
        if counts[group][name]:
            problems.append(f"cover point {name} is waived in the {group.upper()} build but was hit")

    head("Assertion covers")
    say(f"  {'Checker':22} {'Covers':>6} {'Hit':>4}  Fewest hits, per build (unit, LP, DP)")
    checkers = defaultdict(list)
    for (checker, name), hits in sorted(asserts.items()):
        checkers[Path(checker).stem].append((name, hits))
    for checker, covers in checkers.items():
        fewest = [min((hits[g] for name, hits in covers if g in hits), default=None) for g in GROUPS]
        hit = sum(any(hits.values()) for name, hits in covers)
        say(f"  {checker:22} {len(covers):>6} {hit:>4}  " + ", ".join("-" if f is None else str(f) for f in fewest))
        for name, hits in covers:
            reason = waived.get((f"{checker} {name}", "any"))
            if not any(hits.values()):
                say(f"    {name} never hit" + (f": {reason}" if reason else ""))
                if not reason:
                    misses.append(f"assertion cover {checker} {name} never hit")
            elif reason:
                problems.append(f"assertion cover {checker} {name} is waived but was hit")

    say()
    problems += [f"report section {name} is empty" for name in SECTIONS if not shown[name]]
    # A target missed is exit 1, a report that could not be made whole is exit 2
    for problem in problems:
        say(f"FAIL: {problem}", row=False)
    for miss in misses:
        say(f"MISS: {miss}", row=False)
    say("COVERAGE FAILED" if problems else "COVERAGE TARGET MISSED" if misses else "COVERAGE PASSED",
        row=False)
    (Path(args.dir) / "report.txt").write_text("\n".join(output) + "\n")
    return 2 if problems else 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
