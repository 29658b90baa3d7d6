#!/usr/bin/env python3
"""Sort the flop list of one build into fault populations and register classes."""

import argparse
import re
import sys

POPULATIONS = ("datapath", "control", "none")
STATES = ("checked", "gap")
STAGES = 8
M_LAT = {"lp": 2, "dp": 3}
STAGE_SCOPE = re.compile(r"^g_stage\[(\d+)\]\.")
STEP_NAME = re.compile(r"_(m|p)(\d)(\[\d+\])*$")


def fail(text):
    print(f"erm_targets.py: {text}", file=sys.stderr)
    sys.exit(1)


def pattern_regex(pattern):
    # Only * is a wildcard and it stays inside one scope, brackets are literal
    return re.compile("^" + "[^.]*".join(re.escape(part) for part in pattern.split("*")) + "$")


def read_classes(path, build):
    classes = {}
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("class "):
                fields = line.split(None, 4)
                if len(fields) < 5:
                    fail(f"{path}:{number}: expected class, name, population, state, check")
                _, name, population, state, check = fields
                if population not in POPULATIONS:
                    fail(f"{path}:{number}: population {population} unknown")
                if state not in STATES:
                    fail(f"{path}:{number}: state {state} is neither checked nor gap")
                if population == "none" and state != "gap":
                    fail(f"{path}:{number}: a class outside both populations must be a gap")
                if name in classes:
                    fail(f"{path}:{number}: class {name} defined twice")
                classes[name] = {"population": population, "state": state, "check": check}
                continue
            fields = line.split()
            if len(fields) != 3:
                fail(f"{path}:{number}: expected builds, pattern, class")
            builds, pattern, name = fields
            if name not in classes:
                fail(f"{path}:{number}: class {name} not defined above")
            if build not in builds.split(","):
                continue
            rules.append({"line": number, "pattern": pattern, "regex": pattern_regex(pattern),
                          "class": name, **classes[name]})
    if not rules:
        fail(f"{path}: no pattern for build {build}")
    return rules


def live_window(path, build):
    """Cycles after its issue in which a row is in the register, or any."""
    m_lat = M_LAT[build]
    arrival = 2 + 4 * (STAGES - 1) + m_lat + 4
    base = re.sub(r"\[\d+\]$", "", path)

    # Stage s starts at t0 + 2 + 4s. A register named for a step holds the
    # row in that step, the others are drawn over the whole stage.
    stage = STAGE_SCOPE.match(path)
    if stage:
        start = 2 + 4 * int(stage.group(1))
        if ".u_bhold." in path:
            if ".bh_rd_" in path:
                return start - 2, start + 1
            return None
        step = STEP_NAME.search(base)
        if step and ".u_cell." in path:
            index = int(step.group(2)) + (m_lat if step.group(1) == "p" else 0)
            return start + index - 1, start + index + 1
        if ".u_cell.u_mul." in path:
            return start + m_lat - 1, start + m_lat + 1
        if ".u_cell.u_round." in path or path.endswith("stg_valid_out_q"):
            return start + m_lat + 3, start + m_lat + 5
        return start, start + m_lat + 5

    # History entry d holds the row issued d cycles ago
    history = re.match(r"^u_ctl\.u_chk\.chk_hist_q\[(\d+)\]$", path)
    if history:
        return int(history.group(1)), int(history.group(1)) + 1

    if re.match(r"^u_ctl\.u_stage_buf\.(u_a_ram\.ram_q|sbuf_a_row_q)$", base):
        return 0, 3
    if re.match(r"^u_ctl\.u_stage_buf\.(u_c_ram\.ram_q|sbuf_c_\w+)$", base):
        return 0, m_lat + 3
    if re.match(r"^u_ctl\.u_drain\.drn_out_", base):
        return arrival + 1, arrival + 4
    if re.match(r"^u_ctl\.u_drain\.drn_(sb_dly|p_a|ppar_a|flags_a|fpar_a)", base):
        return arrival - 2, arrival + 3
    return None


def read_flops(path):
    flops = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) != 3 or not fields[1].isdigit() or fields[2] not in ("flop", "mem"):
                fail(f"{path}:{number}: unparsed line {line.strip()}")
            flops.append((fields[0], int(fields[1]), fields[2]))
    if not flops:
        fail(f"{path}: empty flop list")
    return flops


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flops", required=True)
    parser.add_argument("--classes", required=True)
    parser.add_argument("--build", required=True, choices=("lp", "dp"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--vlt", help="also write a Verilator file making the targets public")
    args = parser.parse_args()

    rules = read_classes(args.classes, args.build)
    flops = read_flops(args.flops)

    # Every register matches exactly one pattern, every pattern matches something
    used = {rule["line"]: 0 for rule in rules}
    errors = []
    lines = []
    for path, width, kind in flops:
        # Memory words and unpacked array elements share their array's class
        base = re.sub(r"\[\d+\]$", "", path)
        hits = [rule for rule in rules if rule["regex"].match(base)]
        if len(hits) != 1:
            names = ", ".join(rule["pattern"] for rule in hits) or "no pattern"
            errors.append(f"{path} matches {names}")
            continue
        rule = hits[0]
        used[rule["line"]] += 1
        window = live_window(path, args.build) if rule["population"] == "datapath" else None
        window_text = f"{window[0]}:{window[1]}" if window else "any"
        lines.append(f"{path} {width} {kind} {rule['population']} {rule['class']} {rule['state']} "
                     f"{window_text}")
    for rule in rules:
        if used[rule["line"]] == 0:
            errors.append(f"pattern {rule['pattern']} (line {rule['line']}) matches no register")
    if errors:
        for error in errors[:40]:
            print(f"erm_targets.py: {error}", file=sys.stderr)
        fail(f"{len(errors)} class file errors")

    with open(args.out, "w") as handle:
        handle.write(f"# path width kind population class state window, build {args.build}\n")
        handle.write("\n".join(lines) + "\n")

    # Making only the flop names public keeps the rest of the model optimized.
    # The file is rewritten only when a name changes, because the simulator
    # depends on it and takes long to build, while a class change does not
    # touch the simulator.
    if args.vlt:
        names = sorted({re.sub(r"\[\d+\]$", "", line.split()[0]).split(".")[-1]
                        for line in lines if line.split()[3] != "none"})
        text = "`verilator_config\n" + "".join(
            f'public_flat_rw -module "*" -var "{name}"\n' for name in names)
        try:
            with open(args.vlt) as handle:
                old = handle.read()
        except OSError:
            old = None
        if old != text:
            with open(args.vlt, "w") as handle:
                handle.write(text)

    totals = {}
    live = 0
    for line in lines:
        _, width, _, population, _, _, window = line.split()
        totals[population] = totals.get(population, 0) + int(width)
        if window != "any":
            live += int(width)
    summary = ", ".join(f"{name} {bits} bits" for name, bits in sorted(totals.items()))
    print(f"{args.out}: {len(lines)} targets, {summary}, {live} datapath bits aimed at live rows")


if __name__ == "__main__":
    main()
