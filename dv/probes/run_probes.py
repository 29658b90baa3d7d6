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

TABLE = "dv/probes/probes.txt"
EVIDENCE = re.compile(r"^\s*(MISS|UNFLAGGED|CHK MISMATCH|MISMATCH|RPAR MISMATCH|UNDETECTED|ESCAPE|"
                      r"ERROR|TEST FAILED: assertion)")


def read_table(path):
    probes = []
    for number, line in enumerate(open(path), 1):
        line = line.rstrip("\n")
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) not in (7, 8):
            sys.exit(f"{path}:{number}: {len(fields)} fields, 7 or 8 expected")
        probes.append(dict(zip(("name", "cell", "check", "file", "tests", "text", "replacement"), fields),
                           tests=fields[4].split(), reason=(fields + [""])[7]))
    return probes


def make_copy(root, probe, work):
    """A changed copy of rtl/ beside links to the rest, unchanged for a unit's base."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "build"))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    for name in ("dv", "Makefile", "build/venv"):
        os.symlink(os.path.join(root, name), os.path.join(work, name))
    if probe:
        target = os.path.join(work, probe["file"])
        text = open(target).read()
        if text.count(probe["text"]) != 1:
            return f"text found {text.count(probe['text'])} times in {probe['file']}"
        open(target, "w").write(text.replace(probe["text"], probe["replacement"]))
    return None


def verilate(base_obj, arguments):
    """Verilator, then the objects of the unchanged build for every generated file
    that came out the same, so make compiles only what the probe changed. A
    changed header rebuilds everything, because the precompiled header does not
    track the headers it holds."""
    status = subprocess.run(["verilator"] + arguments).returncode
    if status != 0 or not os.path.isdir(base_obj):
        return status
    obj = arguments[arguments.index("-Mdir") + 1]
    generated = [name for name in os.listdir(obj) if os.path.isfile(os.path.join(obj, name))]
    same = {name for name in generated if os.path.isfile(os.path.join(base_obj, name))
            and filecmp.cmp(os.path.join(obj, name), os.path.join(base_obj, name), shallow=False)}
    if any(name.endswith(".h") and name not in same for name in generated):
        return 0
    for name in same:
        shutil.copystat(os.path.join(base_obj, name), os.path.join(obj, name))
    for name in os.listdir(base_obj):
        if name.endswith((".o", ".d", ".gch")):
            shutil.copy2(os.path.join(base_obj, name), os.path.join(obj, name))
    return 0


def run_test(work, test, jobs, timeout, base_obj=None):
    """Killed, survived, timeout or error, with the run's seconds. A run that
    printed its verdict decides, anything else is a build error or a crash."""
    # Coverage counters change no verdict and only slow the build
    command = ["make", "--no-print-directory", f"-j{jobs}", f"JOBS={jobs}", "BUILD=build",
               "COV_VFLAGS_UNIT=", "COV_RUN_FLAGS=", test]
    if base_obj:
        command.append(f"VERILATOR={sys.executable} {os.path.abspath(__file__)} --verilate {base_obj} --")
    log_path, start = os.path.join(work, f"{test}.log"), time.time()
    try:
        with open(log_path, "w") as log:
            status = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "timeout", time.time() - start
    text = open(log_path).read()
    verdict = "survived" if status == 0 and "TEST PASSED" in text else \
        "killed" if "TEST FAILED" in text else "error"
    return verdict, time.time() - start


def evidence(work, test):
    """Kinds of failure in the unit's run log, with a count of each."""
    path = os.path.join(work, "build", "unit", test[len("unit-"):], "run.log")
    kinds = [found.group(1) for found in map(EVIDENCE.match, open(path, errors="replace"))
             if found] if os.path.exists(path) else []
    return " ".join(f"{kind} x{kinds.count(kind)}" for kind in dict.fromkeys(kinds))


def run_probe(root, out, probe, jobs, timeout):
    problem = make_copy(root, probe, os.path.join(out, probe["name"]))
    if problem:
        return probe, "error", problem, []
    runs = []
    for test in probe["tests"]:
        unit = test[len("unit-"):]
        base_obj = os.path.join(out, f"base_{unit}", "build", "unit", unit, "obj")
        verdict, seconds = run_test(os.path.join(out, probe["name"]), test, jobs, timeout, base_obj)
        runs.append((test, verdict, seconds))
        if verdict == "killed":
            return probe, "killed", f"{test} ({evidence(os.path.join(out, probe['name']), test)})", runs
        if verdict != "survived":
            return probe, verdict, test, runs
    return probe, "survived", "", runs


def main():
    if len(sys.argv) > 3 and sys.argv[1] == "--verilate" and sys.argv[3] == "--":
        return verilate(sys.argv[2], sys.argv[4:])
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/probes")
    parser.add_argument("--only", nargs="*", help="probe names to run")
    parser.add_argument("--parallel", type=int, default=1, help="probes at once")
    parser.add_argument("--jobs", type=int, default=2, help="make jobs per probe")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test run")
    args = parser.parse_args()
    root, out = os.path.abspath("."), os.path.abspath(args.out)
    if not os.path.exists(os.path.join(root, "build", "venv", ".done")):
        sys.exit("build/venv is missing, run make venv first")
    probes = read_table(TABLE)
    if args.only:
        by_name = {probe["name"]: probe for probe in probes}
        if set(args.only) - set(by_name):
            sys.exit(f"unknown probes: {' '.join(sorted(set(args.only) - set(by_name)))}")
        probes = [by_name[name] for name in args.only]
    os.makedirs(out, exist_ok=True)

    # The unchanged copy of each unit must pass, and its objects seed the probes
    def run_base(test):
        work = os.path.join(out, f"base_{test[len('unit-'):]}")
        make_copy(root, None, work)
        return test, run_test(work, test, args.jobs, args.timeout)

    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        for test, (verdict, seconds) in pool.map(run_base, sorted({t for p in probes for t in p["tests"]})):
            print(f"base\t{test}\t{verdict}\t{seconds:.0f} s", flush=True)
            if verdict != "survived":
                sys.exit(f"the unchanged copy fails {test}, so no probe can be judged")

    results, verdicts = [], {}
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        jobs = [pool.submit(run_probe, root, out, probe, args.jobs, args.timeout) for probe in probes]
        for job in jobs:
            probe, verdict, where, runs = job.result()
            timing = ", ".join(f"{test} {result} {seconds:.0f} s" for test, result, seconds in runs)
            results.append(f"{probe['name']}\t{probe['cell']}\t{probe['check']}\t{verdict}\t{where}\t{timing}")
            print(results[-1], flush=True)
            verdicts[probe["name"]] = verdict
    with open(os.path.join(out, "results.txt"), "w") as summary:
        summary.write("# name, cell, check point, verdict, test, runs\n" + "\n".join(results) + "\n")

    # Every probe must be killed, unless the table gives the reason no single
    # fault isolates its check. One that could not run is no pass either way.
    reasons = {probe["name"]: probe["reason"] for probe in probes}
    listed = [name for name, verdict in verdicts.items() if verdict == "survived" and reasons[name]]
    failed = [name for name, verdict in verdicts.items() if verdict != "killed" and name not in listed]
    print(f"probes: {sum(verdict == 'killed' for verdict in verdicts.values())} killed, {len(listed)} "
          f"survived with a reason in the table ({' '.join(listed)}), {len(failed)} failed "
          f"({' '.join(failed)})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
