#!/usr/bin/env python3
"""Detection figures, class counts and the miss list of one fault campaign run."""

import argparse
import math
import re
import sys

OUTCOMES = ("none", "corrected", "poisoned", "received", "silent")
REPLAY_LIMIT = 48
CONFIDENCE = 0.95
TRIAL = re.compile(
    r"^TRIAL (\d+) (?:(bit|class) )?(?:(ready|stall) )?(\S+) (\d+) (-?\d+) (\w+) (-?\d+) (-?\d+) ?(.*)$")
BACKPRESSURE = re.compile(r"^CAMPAIGN backpressure in every (\d+) trials, TREADY low (\d+)%")
FIFO_CLASS = "result_fifo"
OUTPUT_CLASS = "output_register"


def binomial_tail(successes, trials, p):
    """P(X >= successes) for X ~ Binomial(trials, p)."""
    if successes <= 0:
        return 1.0
    if p <= 0.0:
        return 0.0
    if p >= 1.0:
        return 1.0
    total = 0.0
    for k in range(successes, trials + 1):
        log_term = (math.lgamma(trials + 1) - math.lgamma(k + 1) - math.lgamma(trials - k + 1)
                    + k * math.log(p) + (trials - k) * math.log1p(-p))
        total += math.exp(log_term)
    return min(total, 1.0)


def lower_bound(successes, trials):
    """One-sided Clopper-Pearson lower bound at CONFIDENCE."""
    if trials == 0 or successes == 0:
        return 0.0
    low, high = 0.0, successes / trials
    for _ in range(60):
        middle = (low + high) / 2
        if binomial_tail(successes, trials, middle) < 1.0 - CONFIDENCE:
            low = middle
        else:
            high = middle
    return low


def read_targets(path):
    targets = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            name, _, _, population, class_name, state, _ = line.split()
            targets[name] = (population, class_name, state)
    return targets


def read_checks(path):
    checks = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("class "):
                _, name, _, _, check = line.strip().split(None, 4)
                checks[name] = check
    return checks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", required=True)
    parser.add_argument("--targets", required=True)
    parser.add_argument("--classes", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--trials", type=int, required=True)
    parser.add_argument("--ci", action="store_true",
                        help="fail on a late replay or a silent flip in a checked class")
    parser.add_argument("--target", type=float, help="detection target in percent")
    parser.add_argument("--stall-every", type=int, default=0,
                        help="backpressure expected in every N trials")
    args = parser.parse_args()

    problems = []
    try:
        targets = read_targets(args.targets)
        checks = read_checks(args.classes)
        with open(args.log) as handle:
            log = handle.read().splitlines()
    except (OSError, ValueError) as error:
        print(f"FAULT CAMPAIGN {args.build}: cannot run: {error}")
        return 1

    trials = []
    done = False
    passed = False
    exit_status = None
    workload = ""
    run_time = "not recorded"
    stall_every = 0
    stall_percent = 0
    for line in log:
        if line.startswith("TRIAL "):
            match = TRIAL.match(line)
            if not match or match.group(4) not in targets or match.group(7) not in OUTCOMES:
                problems.append(f"unparsed trial line: {line}")
                continue
            number, sampling, port, path, bit, cycle, outcome, latency, row, detail = match.groups()
            population, class_name, state = targets[path]
            trials.append({
                "number": int(number), "sampling": sampling or "bit", "port": port or "ready",
                "path": path, "bit": int(bit), "cycle": int(cycle),
                "outcome": outcome, "latency": int(latency), "row": int(row), "detail": detail,
                "population": population, "class": class_name, "state": state,
            })
        elif line.startswith("CAMPAIGN DONE"):
            done = True
        elif BACKPRESSURE.match(line):
            stall_every = int(BACKPRESSURE.match(line).group(1))
            stall_percent = int(BACKPRESSURE.match(line).group(2))
        elif line.startswith("CAMPAIGN workload"):
            workload = line[len("CAMPAIGN "):]
        elif line == "TEST PASSED":
            passed = True
        elif line.startswith("simulator exit status"):
            exit_status = int(line.split()[-1])
        elif line.startswith("run time "):
            run_time = line[len("run time "):]

    if exit_status != 0:
        problems.append(f"simulator exit status {exit_status}")
    if not done:
        problems.append("the campaign did not finish")
    if not passed:
        problems.append("the testbench did not end with TEST PASSED")
    if len(trials) != args.trials:
        problems.append(f"{len(trials)} trials in the log, {args.trials} asked for")
    if args.stall_every and stall_every != args.stall_every:
        problems.append(f"backpressure in every {stall_every or 'no'} trials in the log, "
                        f"every {args.stall_every} asked for")
    for trial in trials:
        wanted = bool(stall_every) and trial["number"] % stall_every == stall_every // 2
        if wanted != (trial["port"] == "stall"):
            problems.append(f"trial {trial['number']} ran with the port {trial['port']}")
            break

    print(f"Fault campaign, {args.build.upper()} build, {len(trials)} trials, {workload}")
    print(f"Run time {run_time}")
    print()

    # Populations and classes
    # Populations count only the trials drawn uniformly over their bits, the
    # classes count every trial
    table = {}
    for trial in trials:
        keys = [("class", trial["class"])]
        if trial["sampling"] == "bit":
            keys.append(("population", trial["population"]))
        for key in keys:
            counts = table.setdefault(key, dict.fromkeys(("hits",) + OUTCOMES, 0))
            counts["hits"] += 1
            counts[trial["outcome"]] += 1

    def row_text(name, counts, note=""):
        return (f"{name:<18} {counts['hits']:>6} {counts['none']:>9} {counts['corrected']:>9} "
                f"{counts['poisoned']:>8} {counts['received']:>8} {counts['silent']:>6}  {note}")

    header = (f"{'':<18} {'hits':>6} {'no effect':>9} {'corrected':>9} {'poisoned':>8} "
              f"{'receiver':>8} {'silent':>6}")
    figures = {}
    print("Trials drawn uniformly over the bits of a population")
    print(header.replace(" " * 18, "population".ljust(18), 1))
    for population in ("datapath", "control"):
        counts = table.get(("population", population), dict.fromkeys(("hits",) + OUTCOMES, 0))
        print(row_text(population, counts))
        detected = counts["corrected"] + counts["poisoned"] + counts["received"]
        altering = detected + counts["silent"]
        figures[population] = (detected, altering)
    print()

    print("Every trial, by register class")
    print(header.replace(" " * 18, "class".ljust(18), 1))
    all_classes = sorted({(population, name) for population, name, _ in targets.values()
                          if population != "none"})
    for population, name in all_classes:
        counts = table.get(("class", name))
        state = next(state for pop, cls, state in targets.values() if cls == name)
        if counts is None:
            print(f"{name:<18} {'not hit':>6}  {state}, {population}")
        else:
            print(row_text(name, counts, f"{state}, {population}"))
    skipped = sorted({name for population, name, _ in targets.values() if population == "none"})
    for name in skipped:
        print(f"{name:<18} not flipped: {checks.get(name, '')}")
    print()

    # Detection figures
    for population in ("datapath", "control"):
        detected, altering = figures[population]
        if altering:
            bound = lower_bound(detected, altering)
            print(f"{population} detection: {detected} of {altering} result-altering flips, "
                  f"{100.0 * detected / altering:.2f}%, one-sided {100 * CONFIDENCE:.0f}% "
                  f"lower bound {100.0 * bound:.2f}%")
        else:
            print(f"{population} detection: no result-altering flip")
    print()

    # Misses
    misses = [trial for trial in trials if trial["outcome"] == "silent"]
    datapath_misses = [trial for trial in misses if trial["population"] == "datapath"]
    output_misses = [trial for trial in datapath_misses if trial["class"] == "output_register"]
    print(f"Miss list: {len(misses)} silent flips ({len(datapath_misses)} datapath, "
          f"{len(output_misses)} of them in the output register)")
    for trial in misses:
        print(f"  {trial['path']} bit {trial['bit']} cycle {trial['cycle']} row {trial['row']} "
              f"[{trial['class']}, {trial['state']}]: {trial['detail']}")
    print()

    # Replay latency
    # Result FIFO and output register, which only backpressure fills
    stalled = [trial for trial in trials if trial["port"] == "stall"]
    print(f"Result backpressure: {len(stalled)} of {len(trials)} trials with TREADY low "
          f"{stall_percent}% of cycles" if stalled else
          f"Result backpressure: none of {len(trials)} trials")
    for class_name in (FIFO_CLASS, OUTPUT_CLASS):
        for port in ("ready", "stall"):
            subset = [trial for trial in trials
                      if trial["class"] == class_name and trial["port"] == port]
            counts = {outcome: sum(trial["outcome"] == outcome for trial in subset)
                      for outcome in OUTCOMES}
            share = f"{100.0 * len(subset) / len(trials):.1f}%" if trials else "-"
            setting = "port ready" if port == "ready" else "port stalled"
            print(f"  {class_name}, {setting}: {len(subset)} trials ({share} of all), "
                  + ", ".join(f"{counts[outcome]} {outcome}" for outcome in OUTCOMES))
    # An output register flip is detected only by the receiver's parity check
    output_other = [trial for trial in trials if trial["class"] == OUTPUT_CLASS
                    and trial["outcome"] not in ("none", "received")]
    for trial in output_other:
        print(f"  output register flip not caught by the receiver: trial {trial['number']} "
              f"{trial['path']} bit {trial['bit']} {trial['outcome']}")
    print()

    # The latency limit holds with the port ready, so stalled trials are
    # shown apart and not held to it
    corrected = [trial for trial in trials if trial["outcome"] == "corrected"]
    unmeasured = [trial for trial in corrected if trial["latency"] < 0]
    measured = [trial for trial in corrected if trial["latency"] >= 0 and trial["port"] == "ready"]
    stalled_measured = [trial for trial in corrected
                        if trial["latency"] >= 0 and trial["port"] == "stall"]
    if measured:
        worst = max(measured, key=lambda trial: trial["latency"])
        print(f"Replay latency: worst {worst['latency']} cycles over {len(measured)} corrected "
              f"trials with the port ready (limit {REPLAY_LIMIT}), {worst['path']} bit "
              f"{worst['bit']}")
    else:
        print("Replay latency: no corrected trial with the port ready")
    if stalled_measured:
        worst = max(stalled_measured, key=lambda trial: trial["latency"])
        print(f"Replay latency with backpressure: worst {worst['latency']} cycles over "
              f"{len(stalled_measured)} corrected trials (no limit), {worst['path']} bit "
              f"{worst['bit']}")
    late = [trial for trial in measured if trial["latency"] > REPLAY_LIMIT]
    for trial in late:
        print(f"  late replay: trial {trial['number']} {trial['path']} bit {trial['bit']} "
              f"{trial['latency']} cycles")
    for trial in unmeasured:
        print(f"  latency not measured: trial {trial['number']} {trial['path']} bit {trial['bit']}")
    print()

    verdict = []
    if args.ci:
        checked_misses = [trial for trial in misses if trial["state"] == "checked"]
        if checked_misses:
            names = sorted({trial["class"] for trial in checked_misses})
            verdict.append(f"{len(checked_misses)} silent flips in checked classes "
                           f"({', '.join(names)})")
        if output_other:
            verdict.append(f"{len(output_other)} output register flips ended other than "
                           f"received or without effect")
        if late:
            verdict.append(f"{len(late)} replays above {REPLAY_LIMIT} cycles")
        if unmeasured:
            verdict.append(f"{len(unmeasured)} corrected trials without a latency")
        if not measured:
            verdict.append("no corrected trial, so the replay latency was not measured")
    if args.target is not None:
        detected, altering = figures["datapath"]
        bound = lower_bound(detected, altering)
        if altering == 0 or 100.0 * bound < args.target:
            verdict.append(f"datapath detection lower bound {100.0 * bound:.2f}% "
                           f"below the {args.target:g}% target")

    for problem in problems[:20]:
        print(f"cannot run: {problem}")
    if problems:
        print(f"FAULT CAMPAIGN {args.build.upper()} FAILED: the campaign did not run cleanly")
        return 1
    for text in verdict:
        print(f"unmet: {text}")
    if verdict:
        print(f"FAULT CAMPAIGN {args.build.upper()} FAILED")
        return 1
    print(f"FAULT CAMPAIGN {args.build.upper()} PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
