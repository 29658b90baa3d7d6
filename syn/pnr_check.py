#!/usr/bin/env python3
"""Routed results of one layout part: every net routed, no DRC, no negative slack."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
FIGURES = ("cells", "macros", "die_area", "utilization", "unrouted")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def section(text, name):
    match = re.search(rf"^erm_pnr {name} begin\n(.*?)^erm_pnr {name} end$", text, re.M | re.S)
    if not match:
        raise ReportError(f"no section '{name}' in erm_pnr.rpt")
    return match.group(1)


def worst_slack(text, check, corner):
    # One line per path group, the worst of them counts
    body = section(text, f"slack {check} {corner}")
    slacks = []
    for line in body.splitlines():
        if not line.strip() or line.startswith("Group") or line.startswith("---"):
            continue
        match = re.match(r"^(\S+)\s+(-?\d+(\.\d+)?)$", line.strip())
        if not match:
            raise ReportError(f"{check} {corner}: line not understood: {line}")
        slacks.append(float(match.group(2)))
    if not slacks:
        raise ReportError(f"{check} {corner}: no path group reported")
    return min(slacks)


def route_violations(log, drc_report):
    counts = re.findall(r"Number of violations = (\d+)\.", read(log))
    if not counts:
        raise ReportError(f"no violation count in {log}")
    listed = len(re.findall(r"^\s*violation type:", read(drc_report), re.M))
    return int(counts[-1]), listed


def port_bits(netlist, top):
    """Data ports of the top module of the routed netlist, one name per bit."""
    text = read(netlist)
    match = re.search(rf"^module {re.escape(top)}\s*\((.*?)^endmodule", text, re.M | re.S)
    if not match:
        raise ReportError(f"no module {top} in {netlist}")
    bits = set()
    for kind, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", match.group(1), re.M
    ):
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            bits.update(f"{name}[{index}]" for index in range(low, high + 1))
        else:
            bits.add(name)
    if not bits:
        raise ReportError(f"no port declaration in {top} of {netlist}")
    return bits


def port_delays(sdc, ports):
    """Ports that lack a minimum or a maximum delay in the routed SDC."""
    found = {"min": set(), "max": set()}
    clocks = set()
    for line in read(sdc).splitlines():
        clock = re.match(r"^create_clock .*\[get_ports \{(\S+)\}\]", line)
        if clock:
            clocks.add(clock.group(1))
            continue
        delay = re.match(r"^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(\S+)\}\]$", line)
        if delay:
            found[delay.group(2)].add(delay.group(3))
    if not clocks:
        raise ReportError(f"no clock in {sdc}")
    data = ports - clocks
    return sorted(data - found["min"]), sorted(data - found["max"])


def run_figures(log_dir):
    """Wall time of every flow step and the largest peak memory."""
    seconds = 0.0
    peak = 0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"no step log in {log_dir}")
    for log in logs:
        for elapsed, memory in re.findall(
            r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", read(log)
        ):
            parts = [float(part) for part in elapsed.split(":")]
            value = 0.0
            for part in parts:
                value = value * 60 + part
            seconds += value
            peak = max(peak, int(memory))
    if peak == 0:
        raise ReportError(f"no time line in the logs of {log_dir}")
    return seconds, peak


def check(work, part, top):
    leaf = Path("asap7") / f"erm_{part}" / "base"
    reports, results, logs = (work / name / leaf for name in ("reports", "results", "logs"))
    text = read(reports / "erm_pnr.rpt")
    if not re.search(r"^erm_pnr done$", text, re.M):
        raise ReportError("erm_pnr.rpt is not complete")

    figures = {}
    for name in FIGURES:
        match = re.search(rf"^erm_pnr {name} (\d+(\.\d+)?)$", text, re.M)
        if not match:
            raise ReportError(f"no figure '{name}' in erm_pnr.rpt")
        figures[name] = float(match.group(1))
    slack = {(c, k): worst_slack(text, k, c) for c in CORNERS for k in CHECKS}
    unchecked = [line for line in section(text, "check_setup").splitlines() if line.strip()]
    drc, listed = route_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    no_min, no_max = port_delays(results / "6_final.sdc", port_bits(results / "6_final.v", top))
    seconds, peak = run_figures(logs)

    print(
        f"{part}: {int(figures['cells'])} cells, {int(figures['macros'])} macros, "
        f"die {figures['die_area']:.0f} um2, utilization {figures['utilization']:.2f}"
    )
    for corner in CORNERS:
        print(
            f"{part}: {corner} worst setup slack {slack[(corner, 'setup')]:.1f} ps, "
            f"worst hold slack {slack[(corner, 'hold')]:.1f} ps, "
            f"reset recovery {slack[(corner, 'recovery')]:.1f} ps, "
            f"removal {slack[(corner, 'removal')]:.1f} ps"
        )
    print(f"{part}: {drc} router DRC violations ({listed} listed), {int(figures['unrouted'])} unrouted nets")
    print(f"{part}: flow time {seconds / 3600:.2f} h, peak memory {peak / 1048576:.1f} GB")

    errors = []
    errors += [f"negative {k} slack at {c}" for (c, k), value in slack.items() if value < 0]
    if drc or listed:
        errors.append(f"{max(drc, listed)} router DRC violations")
    if figures["unrouted"]:
        errors.append(f"{int(figures['unrouted'])} unrouted nets")
    if unchecked:
        errors.append(f"check_setup: {unchecked[0]}")
    if no_min or no_max:
        missing = (no_min + no_max)[:3]
        errors.append(f"ports without a minimum or maximum delay: {len(no_min) + len(no_max)}, {missing}")
    return errors


def main():
    if len(sys.argv) != 4:
        print("usage: pnr_check.py WORK_HOME PART TOP", file=sys.stderr)
        return 2
    work, part, top = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    try:
        errors = check(work, part, top)
    except ReportError as error:
        print(f"pnr {part}: FAILED, {error}")
        return 1
    for error in errors:
        print(f"pnr {part}: {error}")
    print(f"pnr {part}: {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
