#!/usr/bin/env python3
"""Detection figures, class counts and the miss list of one fault campaign run."""

import argparse
import math
import re
import sys

from erm_targets import read_classes

OUTCOMES = ("none", "corrected", "poisoned", "received", "silent")
REPLAY_LIMIT = 48
CONFIDENCE = 0.95
TRIAL = re.compile(r"^TRIAL (\d+) (?:(bit|class) )?(?:(ready|stall) )?(\S+) (\d+) (-?\d+) (\w+) "
                   r"(-?\d+) (-?\d+) ?(.*)$")
BACKPRESSURE = re.compile(r"^CAMPAIGN backpressure in every (\d+) trials, TREADY low (\d+)%")
FIELDS = ("number", "sampling", "port", "path", "bit", "cycle", "outcome", "latency", "row", "detail")


def lower_bound(successes, trials):
    """One-sided Clopper-Pearson lower bound at CONFIDENCE, by bisection on the binomial tail."""
    if trials == 0 or successes == 0:
        return 0.0

    def tail(p):
        return min(1.0, sum(math.exp(math.lgamma(trials + 1) - math.lgamma(k + 1)
                                     - math.lgamma(trials - k + 1) + k * math.log(p)
                                     + (trials - k) * math.log1p(-p))
                            for k in range(successes, trials + 1))) if p > 0.0 else 0.0

    low, high = 0.0, successes / trials
    for _ in range(60):
        middle = (low + high) / 2
        low, high = (middle, high) if tail(middle) < 1.0 - CONFIDENCE else (low, middle)
    return low


def tally(trials):
    return {"hits": len(trials), **{outcome: sum(trial["outcome"] == outcome for trial in trials)
                                    for outcome in OUTCOMES}}


def row_text(name, counts, note=""):
    return (f"{name:<18} {counts['hits']:>6} {counts['none']:>9} {counts['corrected']:>9} "
            f"{counts['poisoned']:>8} {counts['received']:>8} {counts['silent']:>6}  {note}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    for name in ("--log", "--targets", "--classes", "--build"):
        parser.add_argument(name, required=True)
    for name in ("--trials", "--stall-every"):
        parser.add_argument(name, type=int, required=True)
    parser.add_argument("--target", type=float, help="detection target in percent")
    args = parser.parse_args()
    build = args.build.upper()
    try:
        targets = {}
        for line in open(args.targets):
            if line.strip() and not line.startswith("#"):
                name, _, _, population, class_name, state, _ = line.split()
                targets[name] = (population, class_name, state)
        checks = {rule["class"]: rule["check"] for rule in read_classes(args.classes, args.build)}
        log = open(args.log).read().splitlines()
    except (OSError, ValueError) as error:
        print(f"FAULT CAMPAIGN {args.build}: cannot run: {error}")
        return 1

    # Trials and the campaign lines around them
    problems, trials, done, passed, exit_status = [], [], False, False, None
    workload, run_time, stall_every, stall_percent = "", "not recorded", 0, 0
    for line in log:
        match = TRIAL.match(line)
        backpressure = BACKPRESSURE.match(line)
        if line.startswith("TRIAL ") and (not match or match.group(4) not in targets
                                          or match.group(7) not in OUTCOMES):
            problems.append(f"unparsed trial line: {line}")
        elif line.startswith("TRIAL "):
            trial = dict(zip(FIELDS, match.groups()))
            trial.update({key: int(trial[key]) for key in ("number", "bit", "cycle", "latency", "row")},
                         sampling=trial["sampling"] or "bit", port=trial["port"] or "ready")
            trial.update(zip(("population", "class", "state"), targets[trial["path"]]))
            trials.append(trial)
        elif line.startswith("CAMPAIGN DONE"):
            done = True
        elif backpressure:
            stall_every, stall_percent = int(backpressure.group(1)), int(backpressure.group(2))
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
    if stall_every != args.stall_every:
        problems.append(f"backpressure in every {stall_every or 'no'} trials in the log, "
                        f"every {args.stall_every} asked for")
    for trial in trials:
        if (bool(stall_every) and trial["number"] % stall_every == stall_every // 2) != \
                (trial["port"] == "stall"):
            problems.append(f"trial {trial['number']} ran with the port {trial['port']}")
            break

    print(f"Fault campaign, {build} build, {len(trials)} trials, {workload}")
    print(f"Run time {run_time}\n")

    # Populations count only the trials drawn uniformly over their bits, the
    # classes count every trial
    header = (f"{'':<18} {'hits':>6} {'no effect':>9} {'corrected':>9} {'poisoned':>8} "
              f"{'receiver':>8} {'silent':>6}")
    figures = {}
    print("Trials drawn uniformly over the bits of a population")
    print(header.replace(" " * 18, "population".ljust(18), 1))
    for population in ("datapath", "control"):
        counts = tally([trial for trial in trials
                        if trial["sampling"] == "bit" and trial["population"] == population])
        print(row_text(population, counts))
        detected = counts["corrected"] + counts["poisoned"] + counts["received"]
        figures[population] = (detected, detected + counts["silent"])
    print("\nEvery trial, by register class")
    print(header.replace(" " * 18, "class".ljust(18), 1))
    for population, name in sorted({(population, name) for population, name, _ in targets.values()
                                    if population != "none"}):
        state = next(state for _, cls, state in targets.values() if cls == name)
        subset = [trial for trial in trials if trial["class"] == name]
        print(row_text(name, tally(subset), f"{state}, {population}") if subset
              else f"{name:<18} {'not hit':>6}  {state}, {population}")
    for name in sorted({name for population, name, _ in targets.values() if population == "none"}):
        print(f"{name:<18} not flipped: {checks.get(name, '')}")
    print()

    for population, (detected, altering) in figures.items():
        print(f"{population} detection: {detected} of {altering} result-altering flips, "
              f"{100.0 * detected / altering:.2f}%, one-sided {100 * CONFIDENCE:.0f}% lower bound "
              f"{100.0 * lower_bound(detected, altering):.2f}%" if altering
              else f"{population} detection: no result-altering flip")
    print()

    # Misses
    misses = [trial for trial in trials if trial["outcome"] == "silent"]
    datapath_misses = [trial for trial in misses if trial["population"] == "datapath"]
    print(f"Miss list: {len(misses)} silent flips ({len(datapath_misses)} datapath, "
          f"{sum(trial['class'] == 'output_register' for trial in datapath_misses)} of them in the "
          "output register)")
    for trial in misses:
        print(f"  {trial['path']} bit {trial['bit']} cycle {trial['cycle']} row {trial['row']} "
              f"[{trial['class']}, {trial['state']}]: {trial['detail']}")
    print()

    # Result FIFO and output register, which only backpressure fills. An
    # output register flip is detected only by the receiver's parity check.
    stalled = [trial for trial in trials if trial["port"] == "stall"]
    print(f"Result backpressure: {len(stalled)} of {len(trials)} trials with TREADY low "
          f"{stall_percent}% of cycles" if stalled else f"Result backpressure: none of {len(trials)} trials")
    for class_name in ("result_fifo", "output_register"):
        for port, setting in (("ready", "port ready"), ("stall", "port stalled")):
            subset = [trial for trial in trials if trial["class"] == class_name and trial["port"] == port]
            share = f"{100.0 * len(subset) / len(trials):.1f}%" if trials else "-"
            print(f"  {class_name}, {setting}: {len(subset)} trials ({share} of all), "
                  + ", ".join(f"{count} {outcome}" for outcome, count in list(tally(subset).items())[1:]))
    output_other = [trial for trial in trials if trial["class"] == "output_register"
                    and trial["outcome"] not in ("none", "received")]
    for trial in output_other:
        print(f"  output register flip not caught by the receiver: trial {trial['number']} "
              f"{trial['path']} bit {trial['bit']} {trial['outcome']}")
    print()

    # The latency limit holds with the port ready, so stalled trials are
    # shown apart and not held to it
    corrected = [trial for trial in trials if trial["outcome"] == "corrected"]
    unmeasured = [trial for trial in corrected if trial["latency"] < 0]
    measured = {port: [trial for trial in corrected if trial["latency"] >= 0 and trial["port"] == port]
                for port in ("ready", "stall")}
    for port, text, limit in (("ready", "Replay latency", f"with the port ready (limit {REPLAY_LIMIT})"),
                              ("stall", "Replay latency with backpressure", "(no limit)")):
        worst = max(measured[port], key=lambda trial: trial["latency"], default=None)
        if worst:
            print(f"{text}: worst {worst['latency']} cycles over {len(measured[port])} corrected trials "
                  f"{limit}, {worst['path']} bit {worst['bit']}")
        elif port == "ready":
            print("Replay latency: no corrected trial with the port ready")
    late = [trial for trial in measured["ready"] if trial["latency"] > REPLAY_LIMIT]
    for trial in late:
        print(f"  late replay: trial {trial['number']} {trial['path']} bit {trial['bit']} "
              f"{trial['latency']} cycles")
    for trial in unmeasured:
        print(f"  latency not measured: trial {trial['number']} {trial['path']} bit {trial['bit']}")
    print()

    # Checks of every campaign, and the detection target of the full ones
    checked_misses = [trial for trial in misses if trial["state"] == "checked"]
    verdict = [text for found, text in (
        (checked_misses, f"{len(checked_misses)} silent flips in checked classes "
                         f"({', '.join(sorted({trial['class'] for trial in checked_misses}))})"),
        (output_other, f"{len(output_other)} output register flips ended other than received or without effect"),
        (late, f"{len(late)} replays above {REPLAY_LIMIT} cycles"),
        (unmeasured, f"{len(unmeasured)} corrected trials without a latency"),
        (not measured["ready"], "no corrected trial, so the replay latency was not measured")) if found]
    if args.target is not None:
        bound = lower_bound(*figures["datapath"])
        if figures["datapath"][1] == 0 or 100.0 * bound < args.target:
            verdict.append(f"datapath detection lower bound {100.0 * bound:.2f}% "
                           f"below the {args.target:g}% target")

    for problem in problems[:20]:
        print(f"cannot run: {problem}")
    if problems:
        print(f"FAULT CAMPAIGN {build} FAILED: the campaign did not run cleanly")
        return 1
    for text in verdict:
        print(f"unmet: {text}")
    print(f"FAULT CAMPAIGN {build} FAILED" if verdict else f"FAULT CAMPAIGN {build} PASSED")
    return 1 if verdict else 0


if __name__ == "__main__":
    sys.exit(main())
