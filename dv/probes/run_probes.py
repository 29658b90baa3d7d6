#!/usr/bin/env python3
"""Tie-off probes of the cell check points, each on its own copy of rtl/."""

import argparse
import filecmp
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def read_table(path):
    probes = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) not in (7, 8):
                sys.exit(f"{path}:{number}: {len(fields)} fields, 7 or 8 expected")
            name, cell, check, rtl_file, tests, text, replacement = fields[:7]
            reason = fields[7] if len(fields) == 8 else ""
            probes.append(
                {
                    "name": name,
                    "cell": cell,
                    "check": check,
                    "file": rtl_file,
                    "tests": tests.split(),
                    "text": text,
                    "replacement": replacement,
                    "reason": reason,
                }
            )
    return probes


def make_copy(root, probe, work):
    """The probe folder holds a changed copy of rtl/ beside links to the rest.
    The unchanged copy of a unit's base has no probe."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "build"))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    for name in ("dv", "Makefile"):
        os.symlink(os.path.join(root, name), os.path.join(work, name))
    os.symlink(os.path.join(root, "build", "venv"), os.path.join(work, "build", "venv"))

    if probe is None:
        return None
    target = os.path.join(work, probe["file"])
    with open(target) as source:
        text = source.read()
    count = text.count(probe["text"])
    if count != 1:
        return f"text found {count} times in {probe['file']}"
    with open(target, "w") as source:
        source.write(text.replace(probe["text"], probe["replacement"]))
    return None


def verilate(base_obj, arguments):
    """Verilator, then the objects of the unchanged build for every generated
    file that came out the same, so that make compiles only what the probe
    changed. A changed header rebuilds everything, because the precompiled
    header does not track the headers it holds."""
    status = subprocess.run(["verilator"] + arguments).returncode
    if status != 0 or not os.path.isdir(base_obj):
        return status
    obj = arguments[arguments.index("-Mdir") + 1]
    generated = [name for name in os.listdir(obj) if os.path.isfile(os.path.join(obj, name))]

    def same(name):
        base = os.path.join(base_obj, name)
        return os.path.isfile(base) and filecmp.cmp(os.path.join(obj, name), base, shallow=False)

    if not all(same(name) for name in generated if name.endswith(".h")):
        return 0
    for name in generated:
        if same(name):
            shutil.copystat(os.path.join(base_obj, name), os.path.join(obj, name))
    for name in os.listdir(base_obj):
        if name.endswith((".o", ".d", ".gch")):
            shutil.copy2(os.path.join(base_obj, name), os.path.join(obj, name))
    return 0


def run_test(work, test, jobs, timeout, base_obj=None):
    """Returns killed, survived, timeout or error, with the run's seconds"""
    log_path = os.path.join(work, f"{test}.log")
    # Coverage counters change no verdict and only slow the build
    command = ["make", "--no-print-directory", f"-j{jobs}", f"JOBS={jobs}", "BUILD=build",
               "COV_VFLAGS_UNIT=", "COV_RUN_FLAGS=", test]
    if base_obj:
        command.append(f"VERILATOR={sys.executable} {os.path.abspath(__file__)} "
                       f"--verilate {base_obj} --")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            status = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout", time.time() - start
    seconds = time.time() - start
    with open(log_path) as log:
        text = log.read()

    # A run that printed its verdict decides; anything else is a build error or a crash
    if status == 0 and "TEST PASSED" in text:
        return "survived", seconds
    if "TEST FAILED" in text:
        return "killed", seconds
    return "error", seconds


EVIDENCE = re.compile(r"^(MISS|UNFLAGGED|CHK MISMATCH|MISMATCH|RPAR MISMATCH|UNDETECTED|ESCAPE|"
                      r"ERROR|TEST FAILED: assertion)")


def evidence(work, test):
    """Kinds of failure in the run log, with a count of each"""
    path = os.path.join(work, "build", "unit", test[len("unit-"):], "run.log")
    counts = {}
    if os.path.exists(path):
        with open(path, errors="replace") as log:
            for line in log:
                found = EVIDENCE.match(line)
                if found:
                    counts[found.group(1)] = counts.get(found.group(1), 0) + 1
    return " ".join(f"{kind} x{count}" for kind, count in counts.items())


def base_obj(out, test):
    unit = test[len("unit-"):]
    return os.path.join(out, f"base_{unit}", "build", "unit", unit, "obj")


def run_base(root, out, test, jobs, timeout):
    """The unchanged copy of a unit must pass, and its objects seed the probes"""
    work = os.path.join(out, f"base_{test[len('unit-'):]}")
    make_copy(root, None, work)
    return test, run_test(work, test, jobs, timeout)


def run_probe(root, out, probe, jobs, timeout):
    work = os.path.join(out, probe["name"])
    problem = make_copy(root, probe, work)
    if problem:
        return probe, "error", problem, []
    runs = []
    for test in probe["tests"]:
        verdict, seconds = run_test(work, test, jobs, timeout, base_obj(out, test))
        runs.append((test, verdict, seconds))
        if verdict == "killed":
            return probe, "killed", f"{test} ({evidence(work, test)})", runs
        if verdict != "survived":
            return probe, verdict, test, runs
    return probe, "survived", "", runs


def main():
    if len(sys.argv) > 3 and sys.argv[1] == "--verilate" and sys.argv[3] == "--":
        return verilate(sys.argv[2], sys.argv[4:])

    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/probes/probes.txt")
    parser.add_argument("--out", default="build/probes")
    parser.add_argument("--only", nargs="*", help="probe names to run")
    parser.add_argument("--parallel", type=int, default=1, help="probes at once")
    parser.add_argument("--jobs", type=int, default=2, help="make jobs per probe")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test run")
    args = parser.parse_args()

    root = os.path.abspath(".")
    out = os.path.abspath(args.out)
    if not os.path.exists(os.path.join(root, "build", "venv", ".done")):
        sys.exit("build/venv is missing, run make venv first")
    probes = read_table(args.table)
    if args.only:
        unknown = set(args.only) - {probe["name"] for probe in probes}
        if unknown:
            sys.exit(f"unknown probes: {' '.join(sorted(unknown))}")
        by_name = {probe["name"]: probe for probe in probes}
        probes = [by_name[name] for name in args.only]
    os.makedirs(out, exist_ok=True)

    # Unchanged copies first
    tests = sorted({test for probe in probes for test in probe["tests"]})
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        for test, (verdict, seconds) in pool.map(
                lambda test: run_base(root, out, test, args.jobs, args.timeout), tests):
            print(f"base\t{test}\t{verdict}\t{seconds:.0f} s", flush=True)
            if verdict != "survived":
                sys.exit(f"the unchanged copy fails {test}, so no probe can be judged")

    results = []
    verdicts = {}
    reasons = {probe["name"]: probe["reason"] for probe in probes}
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        jobs = [pool.submit(run_probe, root, out, probe, args.jobs, args.timeout)
                for probe in probes]
        for job in jobs:
            probe, verdict, where, runs = job.result()
            timing = ", ".join(f"{test} {verdict_of} {seconds:.0f} s"
                               for test, verdict_of, seconds in runs)
            line = f"{probe['name']}\t{probe['cell']}\t{probe['check']}\t{verdict}\t{where}\t{timing}"
            print(line, flush=True)
            results.append(line)
            verdicts[probe["name"]] = verdict

    with open(os.path.join(out, "results.txt"), "w") as summary:
        summary.write("# name, cell, check point, verdict, test, runs\n")
        summary.write("\n".join(results) + "\n")

    # Every probe must be killed, unless the table gives the reason no single
    # fault isolates its check. One that could not run is no pass either way.
    killed = sum(1 for verdict in verdicts.values() if verdict == "killed")
    listed = [name for name, verdict in verdicts.items()
              if verdict == "survived" and reasons[name]]
    failed = [name for name, verdict in verdicts.items()
              if verdict != "killed" and name not in listed]
    print(f"probes: {killed} killed, {len(listed)} survived with a reason in the table "
          f"({' '.join(listed)}), {len(failed)} failed ({' '.join(failed)})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
