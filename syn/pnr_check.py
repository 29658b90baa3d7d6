#!/usr/bin/env python3
"""Routed results of one layout part: every net routed, no DRC, no negative slack."""

import re
import sys
from pathlib import Path

SLACKS = [(check, corner) for corner in ("WC", "BC")
          for check in ("setup", "hold", "recovery", "removal")]
CUT_SLACKS = [("setup", "WC"), ("hold", "WC"), ("hold", "BC")]
SIDES = {"from": "from cut inputs", "to": "to cut outputs"}


def read(path):
    if not path.is_file():
        sys.exit(f"pnr: FAILED, missing {path}")
    return path.read_text(errors="replace")


def need(match, what):
    if not match:
        sys.exit(f"pnr: FAILED, {what}")
    return match


def worst(text, check, corner):
    # One line per path group under the slack_only header
    body = need(re.search(rf"^erm_pnr slack {check} {corner} begin\n(.*?)^erm_pnr slack",
                          text, re.M | re.S), f"no {check} {corner} section").group(1)
    lines = [line for line in body.splitlines()
             if line.strip() and not line.startswith(("Group", "---"))]
    slacks = [float(need(re.fullmatch(r"\S+\s+(-?\d+(?:\.\d+)?)", line.strip()),
                         f"{check} {corner}: line not understood: {line}").group(1))
              for line in lines]
    return min(need(slacks, f"{check} {corner}: no path group"))


def cut_paths(text, check, corner, side, count):
    # Full path reports, one per path group, of the paths through the cut ports
    body = need(re.search(rf"^erm_pnr cut {check} {corner} {side} begin\n(.*?)^erm_pnr cut {check} {corner} {side} end$",
                          text, re.M | re.S), f"no cut {check} {corner} {side} section").group(1)
    paths = []
    for block in re.split(r"^Startpoint: ", body, flags=re.M)[1:]:
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s+(-?\d+(?:\.\d+)?)\s+slack \((?:MET|VIOLATED)\)$", block, re.M)
        need(end and slack, f"cut {check} {corner} {side}: path not understood")
        paths.append((float(slack.group(1)), block.split()[0], end.group(1)))
    need(paths or not count, f"cut {check} {corner} {side}: {count} ports and no path")
    return min(paths) if paths else None


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: pnr_check.py WORK_HOME PART TOP")
    work, part, top = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    reports, results, logs = (work / kind / "asap7" / f"erm_{part}" / "base"
                              for kind in ("reports", "results", "logs"))

    # Figures and slacks of syn/pnr.tcl
    text = read(reports / "erm_pnr.rpt")
    need(re.search(r"^erm_pnr done$", text, re.M), "erm_pnr.rpt is not complete")
    figure = {name: float(need(re.search(rf"^erm_pnr {name} (\d+(?:\.\d+)?)$", text, re.M),
                               f"no figure {name}").group(1))
              for name in ("cells", "macros", "die_area", "utilization", "unrouted")}
    slack = {key: worst(text, *key) for key in SLACKS}
    unchecked = need(re.search(r"^erm_pnr check_setup begin\n(.*?)^erm_pnr check_setup end$",
                               text, re.M | re.S), "no check_setup section").group(1).split("\n")
    unchecked = [line for line in unchecked if line.strip()]

    # Paths from the cut inputs and to the cut outputs
    inputs, outputs = map(int, need(re.search(r"^erm_pnr cut ports (\d+) inputs (\d+) outputs$", text, re.M),
                                    "no cut port count").groups())
    need(inputs and outputs, f"{inputs} cut inputs and {outputs} cut outputs found by their port delays")
    cut = {(check, corner, side): cut_paths(text, check, corner, side, count)
           for check, corner in CUT_SLACKS for side, count in (("from", inputs), ("to", outputs))}

    # Router DRC, last count of the detailed router and the listed violations
    drc = int(need(re.findall(r"Number of violations = (\d+)\.", read(logs / "5_2_route.log")),
                   "no violation count in 5_2_route.log")[-1])
    drc = max(drc, len(re.findall(r"^\s*violation type:", read(reports / "5_route_drc.rpt"), re.M)))

    # Every data port of the routed netlist with both delays in the routed SDC
    module = need(re.search(rf"^module {re.escape(top)}\s*\((.*?)^endmodule", read(results / "6_final.v"),
                            re.M | re.S), f"no module {top} in 6_final.v").group(1)
    ports = set()
    for msb, lsb, name in re.findall(r"^\s*(?:input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;",
                                     module, re.M):
        bits = range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1) if msb else [None]
        ports.update(name if bit is None else f"{name}[{bit}]" for bit in bits)
    sdc = read(results / "6_final.sdc")
    clocks = set(re.findall(r"^create_clock .*\[get_ports \{(\S+)\}\]", sdc, re.M))
    delays = set(re.findall(r"^set_(?:input|output)_delay .* -(min|max) .*\[get_ports \{(\S+)\}\]$",
                            sdc, re.M))
    need(ports and clocks, "no port in 6_final.v or no clock in 6_final.sdc")
    missing = sorted(f"{port} {kind}" for port in ports - clocks for kind in ("min", "max")
                     if (kind, port) not in delays)

    # Run time and peak memory of the flow steps
    steps = re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                       "".join(read(log) for log in sorted(logs.glob("[1-6]_*.log"))))
    need(steps, "no time line in the step logs")
    hours = sum(int(h or 0) + int(m) / 60 + float(s) / 3600 for h, m, s, _ in steps)
    peak = max(int(kb) for *_, kb in steps) / 1048576

    print(f"{part}: {figure['cells']:.0f} cells, {figure['macros']:.0f} macros, "
          f"die {figure['die_area']:.0f} um2, utilization {figure['utilization']:.2f}")
    for corner in ("WC", "BC"):
        print(f"{part}: {corner} " + ", ".join(f"{check} {slack[(check, corner)]:.1f} ps"
                                              for check, _ in SLACKS[:4]))
    print(f"{part}: {inputs} cut inputs, {outputs} cut outputs")
    for (check, corner, side), (value, start, end) in cut.items():
        print(f"{part}: {check} {corner} {SIDES[side]} {value:.1f} ps, {start} -> {end}")
    print(f"{part}: {drc} router DRC violations, {figure['unrouted']:.0f} unrouted nets")
    print(f"{part}: flow time {hours:.2f} h, peak memory {peak:.1f} GB")

    errors = [f"negative {check} slack at {corner}" for (check, corner), value in slack.items()
              if value < 0]
    errors += [f"negative {check} slack at {corner} {SIDES[side]}"
               for (check, corner, side), (value, *_) in cut.items() if value < 0]
    errors += [f"{drc} router DRC violations"] if drc else []
    errors += [f"{figure['unrouted']:.0f} unrouted nets"] if figure["unrouted"] else []
    errors += [f"check_setup: {unchecked[0]}"] if unchecked else []
    errors += [f"{len(missing)} port delays missing, {missing[:3]}"] if missing else []
    for error in errors:
        print(f"pnr {part}: {error}")
    print(f"pnr {part}: {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
