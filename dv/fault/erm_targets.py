#!/usr/bin/env python3
"""Sort the flop list of one build into fault populations and register classes."""

import argparse
import re
import sys

STAGES = 8
M_LAT = {"lp": 2, "dp": 3}


def fail(text):
    sys.exit(f"erm_targets.py: {text}")


def read_classes(path, build):
    classes, rules = {}, []
    for number, line in enumerate(open(path), 1):
        line, where = line.strip(), f"{path}:{number}"
        if not line or line.startswith("#"):
            continue
        if line.startswith("class "):
            fields = line.split(None, 4)
            if len(fields) < 5:
                fail(f"{where}: expected class, name, population, state, check")
            _, name, population, state, check = fields
            if population not in ("datapath", "control", "none"):
                fail(f"{where}: population {population} unknown")
            if state not in ("checked", "gap"):
                fail(f"{where}: state {state} is neither checked nor gap")
            if population == "none" and state != "gap":
                fail(f"{where}: a class outside both populations must be a gap")
            if name in classes:
                fail(f"{where}: class {name} defined twice")
            classes[name] = {"population": population, "state": state, "check": check}
            continue
        fields = line.split()
        if len(fields) != 3:
            fail(f"{where}: expected builds, pattern, class")
        builds, pattern, name = fields
        if name not in classes:
            fail(f"{where}: class {name} not defined above")
        if build in builds.split(","):
            # Only * is a wildcard and it stays inside one scope
            regex = re.compile("^" + "[^.]*".join(map(re.escape, pattern.split("*"))) + "$")
            rules.append({"line": number, "pattern": pattern, "regex": regex, "class": name,
                          **classes[name]})
    if not rules:
        fail(f"{path}: no pattern for build {build}")
    return rules


def live_window(path, build):
    """Cycles after its issue in which a row is in the register, or None for any."""
    m_lat = M_LAT[build]
    arrival = 2 + 4 * (STAGES - 1) + m_lat + 4
    base = re.sub(r"\[\d+\]$", "", path)

    # Stage s starts at t0 + 2 + 4s. A register named for a step holds the
    # row in that step, the others are drawn over the whole stage.
    stage = re.match(r"^g_stage\[(\d+)\]\.", path)
    if stage:
        start = 2 + 4 * int(stage.group(1))
        if ".u_bhold." in path:
            return (start - 2, start + 1) if ".bh_rd_" in path else None
        step = re.search(r"_(m|p)(\d)(\[\d+\])*$", base)
        if step and ".u_cell." in path:
            index = int(step.group(2)) + (m_lat if step.group(1) == "p" else 0)
            return start + index - 1, start + index + 1
        if ".u_cell.u_mul." in path:
            return start + m_lat - 1, start + m_lat + 1
        if ".u_cell.u_round." in path:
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
    for number, line in enumerate(open(path), 1):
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
    args = parser.parse_args()
    rules = read_classes(args.classes, args.build)

    # Every register matches exactly one pattern, every pattern matches something.
    # Memory words and array elements share their array's class.
    used = {rule["line"]: 0 for rule in rules}
    errors, lines, totals, live = [], [], {}, 0
    for path, width, kind in read_flops(args.flops):
        array = re.sub(r"\[\d+\]$", "", path)
        hits = [rule for rule in rules if rule["regex"].match(array)]
        if len(hits) != 1:
            errors.append(f"{path} matches {', '.join(rule['pattern'] for rule in hits) or 'no pattern'}")
            continue
        rule = hits[0]
        used[rule["line"]] += 1
        window = live_window(path, args.build) if rule["population"] == "datapath" else None
        lines.append(f"{path} {width} {kind} {rule['population']} {rule['class']} {rule['state']} "
                     + (f"{window[0]}:{window[1]}" if window else "any"))
        totals[rule["population"]] = totals.get(rule["population"], 0) + width
        live += width if window else 0
    errors += [f"pattern {rule['pattern']} (line {rule['line']}) matches no register"
               for rule in rules if used[rule["line"]] == 0]
    if errors:
        for error in errors[:40]:
            print(f"erm_targets.py: {error}", file=sys.stderr)
        fail(f"{len(errors)} class file errors")

    with open(args.out, "w") as handle:
        handle.write(f"# path width kind population class state window, build {args.build}\n")
        handle.write("\n".join(lines) + "\n")
    summary = ", ".join(f"{name} {bits} bits" for name, bits in sorted(totals.items()))
    print(f"{args.out}: {len(lines)} targets, {summary}, {live} datapath bits aimed at live rows")


if __name__ == "__main__":
    main()
