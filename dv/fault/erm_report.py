#!/usr/bin/env python3
"""Detection figures, class counts and the miss list of one fault campaign run."""

import argparse
import bisect
import math
import re
import sys

from erm_targets import read_classes

OUTCOMES = ("none", "corrected", "poisoned", "received", "silent")
REPLAY_LIMIT = 48
CONFIDENCE = 0.95
TRIAL = re.compile(r"^TRIAL (\d+) (?:(bit|class|directed:\w+) )?(?:(ready|stall) )?(\S+) (\d+) (-?\d+) (\w+) "
                   r"(-?\d+) (-?\d+) ?(.*)$")
FIELDS = ("number", "sampling", "port", "path", "bit", "cycle", "outcome", "latency", "row", "detail")
RESTART = re.compile(r"restart at row (\d+) tag (\w+)")
AIM = re.compile(r"aimed at row (\d+) tag (\w+)")
UNCORRECTED = re.compile(r"CNT_UNCORR (\d+)")
KINDS = ("nearest FP", "stochastic FP", "MXFP8 E4M3", "MXFP8 E5M2", "INT8", "MXINT8", "INT4", "E2M1", "E2M3",
         "E3M2", "binary64", "binary32")
FORMAT_KINDS = {4: "INT8", 5: "INT4", 6: "E2M1", 7: "E2M3", 8: "binary64", 9: "binary32", 10: "E3M2"}
BT_BIT = 14
MX_BIT = 15
DRAW_LIMIT = 50_000_000


def lower_bound(successes, trials):
    # One-sided Clopper-Pearson bound, by bisection on the binomial tail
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


def command_kind(command):
    fmt = command & 0xF
    if fmt in (2, 3) and command >> MX_BIT & 1:
        return ("MXFP8 E4M3", "MXFP8 E5M2")[fmt - 2]
    if fmt <= 3:
        return "stochastic FP" if command >> 13 & 1 else "nearest FP"
    if fmt == 4 and command >> MX_BIT & 1:
        return "MXINT8"
    return FORMAT_KINDS.get(fmt, f"fmt {fmt}")


def read_workload(path, count):
    """Tag, row count, kind, layout and scaling of the first count instructions of a vector file."""
    workload = []
    for line in open(path):
        fields = line.split()
        if fields[:1] == ["I"]:
            command = int(fields[1], 16)
            workload.append({"tag": f"{command >> 16 & 0xFF:02x}", "rows": (command >> 4 & 7) + 1,
                             "kind": command_kind(command), "bt": bool(command >> BT_BIT & 1),
                             "mx": bool(command >> MX_BIT & 1)})
    return workload[:count]


class Draws:
    """The xorshift generator of erm_campaign.svh, seeded as the campaign seeds it."""

    def __init__(self, seed):
        self.state = (seed ^ 0xC0FFEE01) & 0xFFFFFFFF or 1

    def __call__(self):
        state = self.state
        state ^= (state << 13) & 0xFFFFFFFF
        state ^= state >> 17
        state ^= (state << 5) & 0xFFFFFFFF
        self.state = state
        return state


def replay_aims(trials, order, draw, control_percent, class_every, copies, spans):
    """Row copy aimed at by each trial of a random campaign, or None for a
    storage flip. Returns the first trial whose register, bit or cycle differs
    from the draws, because then nothing after it can be trusted."""
    pools, ends, classes = ([], []), ([], []), ([], [])
    for target in order:
        pool = 0 if target["population"] == "datapath" else 1
        pools[pool].append(target)
        ends[pool].append((ends[pool] or [0])[-1] + target["width"])
        if target["class"] not in classes[pool]:
            classes[pool].append(target["class"])
    if not all(ends):
        return "the target list lacks the datapath or the control population"

    def choose(pool):
        pick = ((draw() << 32) + draw()) % ends[pool][-1]
        index = bisect.bisect_right(ends[pool], pick)
        return pools[pool][index], pick - ends[pool][index] + pools[pool][index]["width"]

    for number, trial in enumerate(trials, 1):
        if trial["number"] != number:
            return f"trial {trial['number']} is in place {number} of the log"
        pool = 1 if draw() % 100 < control_percent else 0
        if number % class_every:
            target, bit = choose(pool)
        else:
            wanted = classes[pool][draw() % len(classes[pool])]
            for _ in range(DRAW_LIMIT):
                target, bit = choose(pool)
                if target["class"] == wanted:
                    break
        if target["window"]:
            first, last = target["window"]
            trial["copy"] = draw() % copies
            flip_at = first + draw() % (last - first + 1)
            in_time = trial["cycle"] >= flip_at
        else:
            trial["copy"] = None
            flip_at = 1 + draw() % spans[trial["port"]]
            in_time = trial["cycle"] == flip_at
        if (target["path"], bit) != (trial["path"], trial["bit"]) or not in_time:
            return (f"trial {number}: the draws give {target['path']} bit {bit} at {flip_at} cycles, "
                    f"the log {trial['path']} bit {trial['bit']} at cycle {trial['cycle']}")
    return None


def aimed_rows(title, column, groups, trials, workload):
    """Trials by a property of the instruction whose row they were aimed at,
    one line per group of instructions and one for the trials with no row."""
    header = f"{'hits':>6} {'no effect':>9} {'corrected':>9} {'poisoned':>8} {'receiver':>8} {'silent':>6}"
    print(f"{title}\n{column:<18} {header}  detected of result-altering")
    for name, chosen in groups + [("no aimed row", None)]:
        subset = [trial for trial in trials
                  if (trial["entry"] is None if chosen is None else trial["entry"] is not None
                      and chosen(trial["entry"]))]
        counts = tally(subset)
        altering = counts["hits"] - counts["none"]
        detected = altering - counts["silent"]
        rows = sum(entry["rows"] for entry in workload if chosen and chosen(entry))
        note = (f"{detected} of {altering}" + (f" ({100.0 * detected / altering:.1f}%)" if altering else "")
                + (f", {rows} rows" if chosen else ", storage and control flips at a drawn cycle"))
        print(row_text(name, counts, note))
    print()


def kind_table(trials, workload, copies):
    """Trials by the format of the aimed row, then by its B layout and block scaling."""
    kinds = [kind for kind in KINDS if any(entry["kind"] == kind for entry in workload)]
    kinds += sorted({entry["kind"] for entry in workload} - set(kinds))
    aimed_rows(f"Trials by the kind of the aimed row, {len(copies)} row copies of {len(workload)} instructions",
               "kind", [(kind, lambda entry, kind=kind: entry["kind"] == kind) for kind in kinds],
               trials, workload)

    # A row of a bt instruction with mx counts on both lines
    aimed_rows("Trials by the B layout and block scaling of the aimed row", "rows",
               [("bt", lambda entry: entry["bt"]), ("mx", lambda entry: entry["mx"]),
                ("neither", lambda entry: not entry["bt"] and not entry["mx"])], trials, workload)


def directed_checks(trials, groups):
    """Group table of a directed run, and what it left unmet."""
    header = f"{'trials':>6} {'no effect':>9} {'corrected':>9} {'poisoned':>8} {'receiver':>8} {'silent':>6}"
    print(f"Directed groups\n{'group':<18} {'rows':<5} {header}")
    for group, rows in groups.items():
        subset = [trial for trial in trials if trial["sampling"] == f"directed:{group}"]
        counts = tally(subset)
        print(f"{group:<18} {rows:<5} {counts['hits']:>6} {counts['none']:>9} {counts['corrected']:>9} "
              f"{counts['poisoned']:>8} {counts['received']:>8} {counts['silent']:>6}")
    print()

    # Every flip must be caught on the row it was aimed at, and a poisoned
    # beat must have been counted as uncorrected
    unmet = [f"directed group {group} not drawn" for group in groups
             if not any(trial["sampling"] == f"directed:{group}" for trial in trials)]
    unmet += [f"trial {trial['number']} is not directed" for trial in trials
              if trial["sampling"][len("directed:"):] not in groups][:1]
    for trial in trials:
        aim, restart = AIM.search(trial["detail"]), RESTART.search(trial["detail"])
        uncorrected = UNCORRECTED.search(trial["detail"])
        where = f"trial {trial['number']} {trial['path']} bit {trial['bit']}"
        if trial["outcome"] not in ("corrected", "poisoned"):
            unmet.append(f"{where} ended {trial['outcome']}: {trial['detail']}")
        elif not aim:
            unmet.append(f"{where} names no aimed row")
        elif trial["outcome"] == "corrected" and (not restart or restart.groups() != aim.groups()):
            unmet.append(f"{where} restarted another row: {trial['detail']}")
        elif trial["outcome"] == "poisoned" and (not uncorrected or uncorrected.group(1) == "0"):
            unmet.append(f"{where} poisoned without an uncorrected count: {trial['detail']}")
    for text in unmet:
        print(f"  {text}")
    if unmet:
        print()
    return unmet


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    for name in ("--log", "--targets", "--classes", "--build"):
        parser.add_argument(name, required=True)
    for name in ("--trials", "--stall-every"):
        parser.add_argument(name, type=int, required=True)
    parser.add_argument("--target", type=float, help="detection target in percent")
    parser.add_argument("--directed", help="directed list of erm_directed.py, whose every flip must be caught")
    parser.add_argument("--control-percent", type=int, help="+controlpct of a random campaign")
    parser.add_argument("--class-every", type=int, help="+classevery of a random campaign")
    args = parser.parse_args()
    build = args.build.upper()
    try:
        targets, order = {}, []
        for line in open(args.targets):
            if line.strip() and not line.startswith("#"):
                name, width, _, population, class_name, state, window = line.split()
                targets[name] = (population, class_name, state)
                if population != "none":
                    order.append({"path": name, "width": int(width), "population": population,
                                  "class": class_name,
                                  "window": None if window == "any" else tuple(map(int, window.split(":")))})
        checks = {rule["class"]: rule["check"] for rule in read_classes(args.classes, args.build)}
        groups = {}
        for line in open(args.directed) if args.directed else ():
            if line.strip() and not line.startswith("#"):
                group, rows = line.split()[:2]
                groups[group] = rows
        log = open(args.log).read()
    except (OSError, ValueError) as error:
        print(f"FAULT CAMPAIGN {args.build}: cannot run: {error}")
        return 1

    # Trials, and the campaign lines around them, of which the last counts
    problems, trials = [], []
    for line in re.findall(r"^TRIAL .*$", log, re.M):
        match = TRIAL.match(line)
        if not match or match.group(4) not in targets or match.group(7) not in OUTCOMES:
            problems.append(f"unparsed trial line: {line}")
            continue
        trial = dict(zip(FIELDS, match.groups()), sampling=match.group(2) or "bit",
                     port=match.group(3) or "ready")
        trial.update({key: int(trial[key]) for key in ("number", "bit", "cycle", "latency", "row")})
        trial.update(zip(("population", "class", "state"), targets[trial["path"]]))
        trials.append(trial)

    def last(pattern, default):
        return (re.findall(pattern, log, re.M) or [default])[-1]

    backpressure = last(r"^CAMPAIGN backpressure in every (\d+) trials, TREADY low (\d+)%, (\d+) cycles",
                        (0, 0, 0))
    stall_every, stall_percent, stalled_span = map(int, backpressure)
    run_time = last(r"^run time (.*)$", "not recorded")
    exit_status = last(r"^simulator exit status.*?(-?\d+)$", None)
    if exit_status != "0":
        problems.append(f"simulator exit status {exit_status}")
    if not re.search(r"^CAMPAIGN DONE", log, re.M):
        problems.append("the campaign did not finish")
    if not re.search(r"^TEST PASSED$", log, re.M):
        problems.append("the testbench did not end with TEST PASSED")
    if len(trials) != args.trials:
        problems.append(f"{len(trials)} trials in the log, {args.trials} asked for")
    if stall_every != args.stall_every:
        problems.append(f"backpressure in every {stall_every or 'no'} trials in the log, "
                        f"every {args.stall_every} asked for")
    problems += [f"trial {trial['number']} ran with the port {trial['port']}" for trial in trials
                 if (bool(stall_every) and trial["number"] % stall_every == stall_every // 2)
                 != (trial["port"] == "stall")][:1]

    # Kind of the row each trial was aimed at. A directed trial names its row
    # and tag. The random draws are not in the log, so they are replayed from
    # the seed and must give the register, bit and cycle of every trial line.
    instructions, _, copies, span = map(int, last(r"^CAMPAIGN workload (\d+) instructions, (\d+) beats, "
                                                    r"(\d+) row copies, (\d+) cycles", (0, 0, 0, 0)))
    vector_path, seed = last(r"^[LD]P build, mode \w+, vectors (\S+), seed (\d+),", ("", 0))
    try:
        workload = read_workload(vector_path, instructions) if instructions else []
    except (OSError, ValueError) as error:
        workload = []
        problems.append(f"cannot read the workload: {error}")
    if not instructions:
        problems.append("the log names no workload")
    row_copies = [(index, row) for index, entry in enumerate(workload) for row in range(entry["rows"])]
    if workload and (len(workload) != instructions or len(row_copies) != copies):
        problems.append(f"the log has {instructions} instructions and {copies} row copies, "
                        f"{vector_path} {len(workload)} and {len(row_copies)}")
    elif workload and args.directed:
        by_tag = {entry["tag"]: entry for entry in workload}
        for trial in trials:
            aim = AIM.search(trial["detail"])
            trial["entry"] = by_tag[aim.group(2)] if aim and aim.group(2) in by_tag else None
    elif workload and None in (args.control_percent, args.class_every):
        problems.append("--control-percent and --class-every are needed to replay the draws")
    elif workload and len(trials) == args.trials:
        mismatch = replay_aims(trials, order, Draws(int(seed)), args.control_percent, args.class_every,
                               copies, {"ready": span, "stall": stalled_span})
        if mismatch:
            problems.append(f"replayed draws differ from the log, {mismatch}")
        for trial in trials if not mismatch else ():
            trial["entry"] = None if trial["copy"] is None else workload[row_copies[trial["copy"]][0]]
    workload_text = last(r"^CAMPAIGN (workload.*)$", "")

    print(f"Fault campaign, {build} build, {len(trials)} trials, {workload_text}")
    print(f"Run time {run_time}\n")

    # Populations count only the trials drawn uniformly over their bits, the
    # classes count every trial. A directed run shows its groups instead of
    # the populations.
    header = f"{'hits':>6} {'no effect':>9} {'corrected':>9} {'poisoned':>8} {'receiver':>8} {'silent':>6}"
    figures, directed_unmet = {}, []
    if args.directed:
        directed_unmet = directed_checks(trials, groups)
        if not groups:
            problems.append(f"directed list {args.directed} has no group")
    else:
        print(f"Trials drawn uniformly over the bits of a population\n{'population':<18} {header}")
    for population in ("datapath", "control"):
        counts = tally([trial for trial in trials
                        if trial["sampling"] == "bit" and trial["population"] == population])
        detected = counts["corrected"] + counts["poisoned"] + counts["received"]
        figures[population] = (detected, detected + counts["silent"])
        if not args.directed:
            print(row_text(population, counts))
    if not args.directed:
        print()
    print(f"Every trial, by register class\n{'class':<18} {header}")
    for population, name in sorted({(population, name) for population, name, _ in targets.values()
                                    if population != "none"}):
        state = next(state for _, cls, state in targets.values() if cls == name)
        subset = [trial for trial in trials if trial["class"] == name]
        if subset or not args.directed:
            print(row_text(name, tally(subset), f"{state}, {population}") if subset
                  else f"{name:<18} {'not hit':>6}  {state}, {population}")
    for name in sorted({name for population, name, _ in targets.values() if population == "none"}):
        print(f"{name:<18} not flipped: {checks.get(name, '')}")
    print()
    if workload and all("entry" in trial for trial in trials):
        kind_table(trials, workload, row_copies)
    if not args.directed:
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
    output_other = [trial for trial in trials if trial["class"] == "output_register"
                    and trial["outcome"] not in ("none", "received")]
    if not args.directed:
        print(f"Result backpressure: {len(stalled)} of {len(trials)} trials with TREADY low "
              f"{stall_percent}% of cycles" if stalled else f"Result backpressure: none of {len(trials)} trials")
        for class_name in ("result_fifo", "output_register"):
            for port, setting in (("ready", "port ready"), ("stall", "port stalled")):
                subset = [trial for trial in trials if trial["class"] == class_name and trial["port"] == port]
                share = f"{100.0 * len(subset) / len(trials):.1f}%" if trials else "-"
                print(f"  {class_name}, {setting}: {len(subset)} trials ({share} of all), "
                      + ", ".join(f"{count} {outcome}" for outcome, count in list(tally(subset).items())[1:]))
    for trial in output_other:
        print(f"  output register flip not caught by the receiver: trial {trial['number']} "
              f"{trial['path']} bit {trial['bit']} {trial['outcome']}")
    if output_other or not args.directed:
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
    if directed_unmet:
        verdict.append(f"{len(directed_unmet)} directed flips or groups unmet")
    bound = 100.0 * lower_bound(*figures["datapath"])
    if args.target is not None and (figures["datapath"][1] == 0 or bound < args.target):
        verdict.append(f"datapath detection lower bound {bound:.2f}% below the {args.target:g}% target")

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
