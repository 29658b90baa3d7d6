#!/usr/bin/env python3
"""Line, branch and cover point report of the coverage data left by make test."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0
HOLES = 12
GROUPS = ("unit", "lp", "dp")
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else", "block"}
SECTIONS = ("Runs", "Files", "Uncovered points", "Exclusions", "Cover points", "Assertion covers")
POINT = re.compile(r"C '(.*)' (\d+)")


def read_points(path):
    """Points of a data file by (file, line, name, kind, arm), summed over instances."""
    points = {}
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if raw and not raw.startswith("#"):
            match = POINT.fullmatch(raw)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            f = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01") if item)
            key = (f.get("f", ""), int(f.get("l", "0")), f.get("n", ""), f.get("t", ""), f.get("o", ""))
            span = {n for part in filter(None, f.get("S", "").split(","))
                    for low, _, high in [part.partition("-")] for n in range(int(low), int(high or low) + 1)}
            points[key] = {"file": key[0], "line": key[1], "kind": key[3], "arm": key[4],
                           "span": span or ({key[1]} if key[3] == "line" else set()),
                           "count": points.get(key, {"count": 0})["count"] + int(match.group(2))}
    return points


def rules(path, fields):
    """Lines of a rule file without comments, split at |, None when malformed."""
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if raw.strip() and not raw.lstrip().startswith("#"):
            parts = [part.strip() for part in raw.split("|")]
            yield f"{path}:{number}", parts if len(parts) == fields and all(parts) else None


def region(where, text):
    """Source lines of an exclusion: N, N-M, /pattern/ or function NAME."""
    numbered = list(enumerate(text, 1))
    if where.startswith("function "):
        name = re.escape(where.split()[1])
        start = next((n for n, line in numbered if re.search(rf"^\s*function\b.*\b{name}\s*[;(]", line)), 0)
        end = next((n for n, line in numbered[start:] if re.match(r"\s*endfunction\b", line)), start)
        return set(range(start, end + 1)) if start else set()
    if where.startswith("/") and where.endswith("/"):
        return {n for n, line in numbered if re.search(where[1:-1], line)}
    low, _, high = where.partition("-")
    return set(range(int(low), int(high or low) + 1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", nargs="+", required=True, help="group:folder, group unit, lp or dp")
    parser.add_argument("--rtl", nargs="+", required=True)
    for name in ("--dir", "--exclusions", "--cover-points", "--known-failures", "--lp-top-off"):
        parser.add_argument(name, required=True)
    args = parser.parse_args()
    out, problems, misses, rows = [], [], [], defaultdict(int)
    section = ""

    def say(text="", row=True):
        out.append(text)
        print(text)
        rows[section] += row

    # Runs, stale or missing data, and one merge per group by verilator_coverage
    section = "Runs"
    say(f"\n{section}", False)
    known = {line.strip() for line in Path(args.known_failures).read_text().splitlines()
             if line.strip() and not line.startswith("#")}
    runs, points, compiled = defaultdict(list), {}, set()
    for item in args.runs:
        group, _, folder = item.partition(":")
        if group not in GROUPS:
            problems.append(f"run {item}: unknown group")
        runs[group].append(Path(folder))
    Path(args.dir).mkdir(parents=True, exist_ok=True)
    for group in GROUPS:
        data = []
        for run in runs[group]:
            name, obj = (f"unit-{run.name}", run / "obj") if group == "unit" else \
                (f"top-run-{run.name}", run.parent / "obj")
            compiled.update(word for depend in obj.glob("*__ver.d") for word in depend.read_text().split())
            built = max((binary.stat().st_mtime for binary in obj.glob("*tb_*")
                         if binary.is_file() and os.access(binary, os.X_OK)), default=0)
            dat = run / "coverage.dat"
            if dat.is_file() and dat.stat().st_mtime < built:
                problems.append(f"{name}: coverage data older than its binary")
            elif dat.is_file():
                # verilator_coverage skips a line it cannot read, so each file is read here too
                data.append(str(dat))
                try:
                    read_points(dat)
                except ValueError as error:
                    problems.append(str(error))
            elif name in known:
                say(f"  {name}: known failure without coverage data")
            else:
                problems.append(f"{name}: no coverage data")
        say(f"  {group:5} {len(data):3} of {len(runs[group]):3} runs with coverage data")
        merged, points[group] = Path(args.dir) / f"{group}.dat", {}
        try:
            if data and subprocess.run(["verilator_coverage", "--write", str(merged)] + data).returncode:
                raise ValueError(f"verilator_coverage --write {merged.name} failed")
            points[group] = read_points(merged) if data else {}
        except (ValueError, OSError) as error:
            problems.append(str(error))
        if not points[group]:
            problems.append(f"no coverage data from the {group} runs")

    # Design points summed by source location over the groups, then the exclusions
    source = {name: Path(name).read_text(errors="replace").splitlines() for name in sorted(args.rtl)}
    design, counted_by, asserts = {}, defaultdict(set), defaultdict(dict)
    for group in GROUPS:
        for key, point in points[group].items():
            if point["kind"] == "user":
                asserts[Path(point["file"]).stem, point["arm"]][group] = point["count"]
            elif point["file"] in source and (point["kind"] not in ("line", "branch") or point["arm"] not in ARMS):
                problems.append(f"{point['file']}:{point['line']}: unknown point {point['kind']} {point['arm']}")
            elif point["file"] in source:
                counted_by[point["file"]].add(group)
                design[key] = dict(point, count=design.get(key, {"count": 0})["count"] + point["count"])
    exclusions = []
    for origin, parts in rules(args.exclusions, 3):
        try:
            if parts is None or parts[0] not in source:
                raise ValueError("needs an RTL file | region | reason")
            where, _, arm = parts[1].partition(" arm=")
            exclusions.append({"origin": origin, "file": parts[0], "arm": arm.strip(), "reason": parts[2],
                               "lines": region(where.strip(), source[parts[0]]), "matched": 0, "hit": 0})
        except (ValueError, re.error) as error:
            problems.append(f"{origin}: {error}")
    kept, excluded = defaultdict(list), defaultdict(int)
    for point in design.values():
        rule = next((rule for rule in exclusions if point["file"] == rule["file"]
                     and point["line"] in rule["lines"] and rule["arm"] in ("", point["arm"])), None)
        if rule:
            rule["matched"] += 1
            rule["hit"] += point["count"] > 0
            excluded[point["file"]] += 1
        else:
            kept[point["file"]].append(point)

    # Lines and branches of each file against the limit
    section = "Files"
    say(f"\n{section}", False)
    say(f"  {'File':26} {'Lines':>9} {'%':>5} {'Branches':>9} {'%':>5} {'Excl':>4}  Counted by")
    lp_off = set(re.findall(r'coverage_off\s+-file\s+"([^"]+)"', Path(args.lp_top_off).read_text()))
    holes = {}
    for name in source:
        if name not in kept and not excluded[name]:
            say(f"  {name[4:]:26} {'no coverage points' if name in compiled else 'not compiled':>22}")
            if name not in compiled:
                problems.append(f"{name}: not compiled into any run")
            continue
        lines = defaultdict(bool)
        for point in kept[name]:
            for line in point["span"]:
                lines[line] |= point["count"] > 0
        branches = [point["count"] > 0 for point in kept[name] if point["kind"] == "branch"]
        figures = ""
        for kind, hit, total in (("lines", sum(lines.values()), len(lines)),
                                 ("branches", sum(branches), len(branches))):
            value = 100.0 * hit / total if total else 100.0
            figures += f" {f'{hit}/{total}':>9} {f'{value:.1f}' if total else '-':>5}"
            if value < LIMIT:
                misses.append(f"{name}: {hit} of {total} {kind} ({value:.1f}%) is below {LIMIT:.0f}%")
        note = " (LP top uninstrumented)" if name in lp_off and runs["lp"] else ""
        say(f"  {name[4:]:26}{figures} {excluded[name]:>4}  "
            + " ".join(group for group in GROUPS if group in counted_by[name]) + note)
        holes[name] = sorted((point for point in kept[name] if point["count"] == 0), key=lambda p: p["line"])

    section = "Uncovered points"
    say(f"\n{section}", False)
    for name, missed in holes.items():
        for point in missed[:HOLES]:
            say(f"  {name}:{point['line']} {point['arm']:9} {source[name][point['line'] - 1].strip()[:60]}")
        if len(missed) > HOLES:
            say(f"  {name}: {len(missed) - HOLES} more")
    if not any(holes.values()):
        say("  none")

    section = "Exclusions"
    say(f"\n{section} (points, of them hit)", False)
    for rule in exclusions:
        say(f"  {rule['origin']}: {rule['matched']}, {rule['hit']}: {rule['reason']}")
        if rule["matched"] == 0 or rule["hit"]:
            problems.append(f"{rule['origin']}: matches {rule['matched']} points, of them {rule['hit']} hit")

    # Cover lines of the top-level testbench, summed per build
    shapes, waived = [], {}
    for origin, parts in rules(args.cover_points, 2):
        words = parts[0].split() if parts else [""]
        names = [name.strip() for name in parts[1].split(",")] if parts else []
        pattern = re.escape(parts[0]).replace(r"\*", r"\w+").replace("N", r"(\d+)") if parts else ""
        if words[0] == "cover:" and pattern.count(r"(\d+)") == len(names):
            shapes.append((re.compile(pattern), names))
        elif words[0] == "zero" and len(words) >= 3:
            waived[" ".join(words[2:]), words[1]] = parts[1]
        else:
            problems.append(f"{origin}: needs 'cover: SHAPE | names' or 'zero BUILD NAME | reason'")
    counts = {group: defaultdict(int) for group in ("lp", "dp")}
    for group, run in ((group, run) for group in counts for run in runs[group]):
        log = run / "run.log"
        for line in log.read_text(errors="replace").splitlines() if log.is_file() else []:
            found = next(((match, names) for pattern, names in shapes
                          for match in [pattern.fullmatch(line.strip())] if match), None)
            if line.startswith("cover:") and not found:
                problems.append(f"{run.name}: unparsed cover line: {line.strip()}")
            elif line.startswith("cover:"):
                for name, value in zip(found[1], found[0].groups()):
                    counts[group][name] += int(value)

    section = "Cover points"
    say(f"\n{section}", False)
    say(f"  {'Testbench count':48} {'LP':>8} {'DP':>8}")
    for name in (name for pattern, names in shapes for name in names):
        zero = [group for group in counts if counts[group][name] == 0]
        notes = [f"{group.upper()} zero: {waived[name, group]}" for group in zero if (name, group) in waived]
        misses += [f"cover point {name} not hit in the {group.upper()} build" for group in zero
                   if (name, group) not in waived]
        say(f"  {name:48} {counts['lp'][name]:>8} {counts['dp'][name]:>8}  {'; '.join(notes)}")
    problems += [f"cover point {name} is waived in the {group.upper()} build but was hit"
                 for name, group in waived if group in counts and counts[group][name]]

    # Cover properties of the bound checkers, each hit by some run of some group
    section = "Assertion covers"
    say(f"\n{section}", False)
    say(f"  {'Checker':22} {'Covers':>6} {'Hit':>4}  Fewest hits, per build (unit, LP, DP)")
    for checker in sorted({checker for checker, name in asserts}):
        covers = sorted((name, hits) for (owner, name), hits in asserts.items() if owner == checker)
        fewest = [min((hits[g] for name, hits in covers if g in hits), default="-") for g in GROUPS]
        say(f"  {checker:22} {len(covers):>6} {sum(any(hits.values()) for name, hits in covers):>4}  "
            + ", ".join(map(str, fewest)))
        for name, hits in covers:
            reason = waived.get((f"{checker} {name}", "any"))
            if not any(hits.values()):
                say(f"    {name} never hit" + (f": {reason}" if reason else ""))
                misses += [] if reason else [f"assertion cover {checker} {name} never hit"]
            elif reason:
                problems.append(f"assertion cover {checker} {name} is waived but was hit")

    # A missed target is exit 1, a report that could not be made whole exit 2
    problems += [f"report section {name} is empty" for name in SECTIONS if not rows[name]]
    for line in [""] + [f"FAIL: {p}" for p in problems] + [f"MISS: {m}" for m in misses] + \
            ["COVERAGE FAILED" if problems else "COVERAGE TARGET MISSED" if misses else "COVERAGE PASSED"]:
        say(line, False)
    (Path(args.dir) / "report.txt").write_text("\n".join(out) + "\n")
    return 2 if problems else 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
