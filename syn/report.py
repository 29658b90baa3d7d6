#!/usr/bin/env python3
"""Summary of the synthesis parts: cells, flops, macros, timing and voted copies."""

import json
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

# Cells per lane cell planned by the architecture
PLAN_CELLS = {"lp_stage": 8000, "dp_stage": 15000}
LANES = {"lp_stage": 4, "dp_stage": 1}
WORST_PATHS = 10

FLOP_RE = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO_RE = re.compile(r"^fake(regfile|ram)")
STEP_RE = re.compile(r"_(m\d|p\d|a\d)(_q)?$")
# One copy of a voted register: seq_ctl_a_q, slt_rec_b_q, u_vote.vote_c_q, rst_a_meta
COPY_RE = re.compile(r"^(.*_)([abc])(_[A-Za-z]\w*)$")
# Parts whose RTL must hold voted registers
VOTED_PARTS = {"ctl"}


class ReportError(Exception):
    pass


def part_dirs(synth_dir, part):
    base = synth_dir / part
    leaf = Path("asap7") / f"erm_{part}" / "base"
    return base / "reports" / leaf, base / "results" / leaf


def parse_stat(path):
    """Local cell counts per module and per cell type from the Yosys stat."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    modules = {}
    module = None
    in_cells = False
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            module = None if header.group(1) == "design hierarchy" else header.group(1)
            in_cells = False
            if module is not None:
                modules[module] = {"cells": None, "types": Counter()}
            continue
        if module is None:
            continue
        total = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
        if total:
            modules[module]["cells"] = int(total.group(1))
            in_cells = True
            continue
        if in_cells:
            kind = re.match(r"^\s+(\d+)\s+\S+\s+(\S+)$", line)
            if kind and kind.group(2) != "submodules":
                modules[module]["types"][kind.group(2)] += int(kind.group(1))
            elif not line.strip() or line.strip().startswith("Chip area"):
                in_cells = False
            elif kind is None and not re.match(r"^\s+\d+\s+\S+\s+\S+", line):
                raise ReportError(f"{path}: cannot parse '{line.strip()}'")
    if not modules:
        raise ReportError(f"{path}: no module statistics")
    for name, data in modules.items():
        if data["cells"] is None:
            # A module holding only submodules has no cell line
            data["cells"] = 0
        # Submodule instances are listed after the cell types, drop them
        for kind in list(data["types"]):
            if kind in modules:
                data["types"].pop(kind)
        if sum(data["types"].values()) != data["cells"]:
            raise ReportError(f"{path}: cell types of {name} do not add up")
    return modules


def base_name(module):
    return module.split("$")[0]


def flop_classes(netlist):
    """Flop counts per (module, register name) from the mapped netlist."""
    if not netlist.is_file():
        raise ReportError(f"missing {netlist}")
    classes = Counter()
    module = None
    for line in netlist.read_text().splitlines():
        start = re.match(r"^module\s+(\\\S+|\w+)", line)
        if start:
            module = base_name(start.group(1).lstrip("\\"))
            continue
        cell = re.match(r"^\s+(\w+)\s+(\\\S+|\w+)\s*\($", line)
        if cell and FLOP_RE.match(cell.group(1)):
            name = cell.group(2).lstrip("\\")
            name = re.sub(r"\$.*$", "", name)
            name = re.sub(r"\[\d+\]$", "", name)
            name = name.split(".")[-1]
            classes[(module, name)] += 1
    return classes


def instance_path(module):
    """Instance path below the part's top. Slang names the module of every
    instance after its path (erm_seq$erm_ctl.u_seq), the top has no path."""
    module = module.lstrip("\\")
    if "$" not in module:
        return None
    path = module.split("$", 1)[1]
    return path.split(".", 1)[1] if "." in path else ""


def full_name(path, name):
    return f"{path}.{name}" if path else name


def flop_bits(netlist):
    """Bit indices of every register in the mapped netlist, by full path."""
    bits = defaultdict(set)
    path = None
    tops = set()
    for line in netlist.read_text().splitlines():
        start = re.match(r"^module\s+(\\\S+|\w+)", line)
        if start:
            path = instance_path(start.group(1))
            if path is None:
                tops.add(start.group(1))
                path = ""
            continue
        cell = re.match(r"^\s+(\w+)\s+(\\\S+|\w+)\s*\($", line)
        if cell and FLOP_RE.match(cell.group(1)):
            name = re.sub(r"\$_[A-Z0-9_]+_$", "", cell.group(2).lstrip("\\"))
            index = re.match(r"^(.*)\[(\d+)\]$", name)
            register, bit = (index.group(1), int(index.group(2))) if index else (name, 0)
            bits[full_name(path, register)].add(bit)
    if len(tops) != 1:
        raise ReportError(f"{netlist}: {len(tops)} modules not named after an instance")
    return bits


def rtl_registers(path):
    """Width and lowest index of every register of the part's RTL, from the
    flops of the canonical RTLIL that synthesis started from."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    design = json.loads(path.read_text())
    registers = {}
    tops = 0
    for module_name, module in design["modules"].items():
        module_path = instance_path(module_name)
        if module_path is None:
            tops += 1
            module_path = ""
        wires = {}
        for name, net in module["netnames"].items():
            for bit in net["bits"]:
                wires.setdefault(bit, (name, net))
        for cell_name, cell in module["cells"].items():
            q = cell["connections"]["Q"]
            if cell_name.startswith("$driver$"):
                name = re.sub(r"\[\d+(:\d+)?\]$", "", cell_name[len("$driver$"):])
                net = module["netnames"].get(name, {"bits": q})
            else:
                name, net = wires.get(q[0], (None, None))
            if net is None:
                raise ReportError(f"{path}: flop {cell_name} in {module_name} has no register")
            registers[full_name(module_path, name)] = (len(net["bits"]), net.get("offset", 0))
    if tops > 1:
        raise ReportError(f"{path}: {tops} modules with flops not named after an instance")
    return registers


def check_copies(part, registers, bits):
    """Every voted register of the RTL must keep each of its three copies whole.
    For each register the RTL holds as X_a_Y, X_b_Y and X_c_Y, the netlist must
    have one flop for every bit index of every copy."""
    groups = defaultdict(dict)
    for name, shape in registers.items():
        match = COPY_RE.match(name)
        if match:
            groups[match.group(1) + "*" + match.group(3)][match.group(2)] = (name, shape)
    triples = {key: copies for key, copies in groups.items() if len(copies) == 3}
    if not triples:
        if part in VOTED_PARTS:
            raise ReportError(f"{part}: no voted register found in the RTL")
        print("voted copies: none in the RTL of this part")
        return
    rows = []
    merged = []
    for key, copies in sorted(triples.items()):
        shapes = {shape for _, shape in copies.values()}
        if len(shapes) != 1:
            raise ReportError(f"{part}: the copies of {key} differ in the RTL")
        width, offset = shapes.pop()
        expected = set(range(offset, offset + width))
        counts = []
        for letter in "abc":
            name = copies[letter][0]
            kept = bits.get(name, set())
            counts.append(len(kept & expected))
            if kept != expected:
                merged.append(f"{name} keeps {len(kept & expected)} of {width} bits")
        rows.append((key, width, counts))
    total = sum(width for _, width, _ in rows)
    print(f"voted copies: {len(rows)} registers of {total} bits, netlist flops per copy")
    print(f"{'register':<52} {'bits':>5} {'a':>5} {'b':>5} {'c':>5}")
    for key, width, counts in rows:
        print(f"{short(key, 52):<52} {width:>5} " + " ".join(f"{n:>5}" for n in counts))
    if merged:
        more = f"; and {len(merged) - 4} more" if len(merged) > 4 else ""
        raise ReportError(f"{part}: voted copies merged or removed ({len(merged)}): " +
                          "; ".join(merged[:4]) + more)


def parse_sta(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    worst = re.search(r"^worst slack max (\S+)$", text, re.M)
    tns = re.search(r"^tns max (\S+)$", text, re.M)
    failing = re.search(r"^violating endpoints (\d+)$", text, re.M)
    if not (worst and tns and failing):
        raise ReportError(f"{path}: worst slack, tns or violator count missing")
    setup = re.search(r"^check_setup begin$(.*?)^check_setup end$", text, re.M | re.S)
    if setup is None:
        raise ReportError(f"{path}: check_setup section missing")
    if setup.group(1).strip():
        raise ReportError(f"{path}: check_setup reports {setup.group(1).strip()}")

    internal = re.search(r"^reg2reg begin$(.*?)^reg2reg end$", text, re.M | re.S)
    if internal is None:
        raise ReportError(f"{path}: reg2reg section missing")
    text = text.replace(internal.group(0), "")
    through = {"reg2reg": (0, parse_paths(path, internal.group(1)))}
    ports = []
    for match in re.finditer(r"^port (max|min) (\S+) (\S+) begin$(.*?)^port \1 \2 \3 end$",
                             text, re.M | re.S):
        ports.append((match.group(1), match.group(2), match.group(3),
                      parse_paths(path, match.group(4))[0]))
        text = text.replace(match.group(0), "")
    through["ports"] = ports
    for match in re.finditer(r"^through (\S+) begin, (\d+) cells$(.*?)^through \1 end$",
                             text, re.M | re.S):
        through[match.group(1)] = (int(match.group(2)), parse_paths(path, match.group(3)))
        text = text.replace(match.group(0), "")
    return float(worst.group(1)), float(tns.group(1)), int(failing.group(1)), \
        parse_paths(path, text), through


def parse_paths(path, text):
    paths = []
    for block in re.split(r"^Startpoint: ", text, flags=re.M)[1:]:
        start = block.split("\n", 1)[0].split(" (")[0].strip()
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        arrival = re.search(r"^\s+(-?[\d.]+)\s+data arrival time$", block, re.M)
        slack = re.search(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$", block, re.M)
        if not (end and arrival and slack):
            raise ReportError(f"{path}: cannot parse the path from {start}")
        levels = 0
        buffers = 0
        for row in block.splitlines():
            cell = re.search(r"/\S+ \((\S+)\)$", row)
            if cell and re.match(r"^\s+\d+\s", row):
                kind = cell.group(1)
                if FLOP_RE.match(kind) or MACRO_RE.match(kind):
                    continue
                levels += 1
                if kind.startswith("BUF") or kind.startswith("INV"):
                    buffers += 1
        paths.append(
            {
                "start": start,
                "end": end.group(1),
                "arrival": float(arrival.group(1)),
                "slack": float(slack.group(1)),
                "levels": levels,
                "buffers": buffers,
            }
        )
    if len(paths) == 0:
        raise ReportError(f"{path}: no timing paths")
    return paths


def short(name, width=58):
    return name if len(name) <= width else "..." + name[-(width - 3):]


def report_part(synth_dir, part):
    reports, results = part_dirs(synth_dir, part)
    modules = parse_stat(reports / "synth_stat.txt")
    worst, tns, failing, paths, through = parse_sta(reports / "erm_sta.rpt")
    classes = flop_classes(results / "1_2_yosys.v")

    per_module = defaultdict(lambda: [0, 0, 0])
    types = Counter()
    for name, data in modules.items():
        entry = per_module[base_name(name)]
        entry[0] += 1
        entry[1] += data["cells"]
        entry[2] += sum(n for k, n in data["types"].items() if FLOP_RE.match(k))
        types.update(data["types"])
    cells = sum(data["cells"] for data in modules.values())
    flops = sum(n for k, n in types.items() if FLOP_RE.match(k))
    macros = sum(n for k, n in types.items() if MACRO_RE.match(k))
    flop_total = sum(classes.values())
    if flop_total != flops:
        raise ReportError(f"{part}: {flop_total} flops in the netlist, {flops} in the stat")

    print(f"== {part}: {cells} cells, {flops} flops, {macros} macros, "
          f"worst slack {worst:.1f} ps, TNS {tns:.1f} ps, {failing} failing endpoints")
    print(f"{'module':<24} {'inst':>4} {'cells':>8} {'flops':>7}")
    for name, (count, module_cells, module_flops) in sorted(
            per_module.items(), key=lambda item: -item[1][1]):
        print(f"{name:<24} {count:>4} {module_cells:>8} {module_flops:>7}")

    steps = Counter()
    for (module, name), count in classes.items():
        step = STEP_RE.search(name)
        steps[step.group(1) if step else "other"] += count
    print("flops per step: " + ", ".join(f"{k} {v}" for k, v in sorted(steps.items())))
    print(f"{'largest register groups (module, register)':<62} {'flops':>6}")
    for (module, name), count in classes.most_common(12):
        print(f"{short(module + ' ' + name, 62):<62} {count:>6}")

    if part in PLAN_CELLS:
        lanes = LANES[part]
        per_lane = cells / lanes
        print(f"per lane: {per_lane:.0f} cells including the stage and held B share, "
              f"plan {PLAN_CELLS[part]}")

    print(f"{'worst paths':<4} {'slack':>7} {'arrival':>8} {'lvl':>4} {'buf':>4}  start -> end")
    for entry in paths[:WORST_PATHS]:
        print(f"{'':<4} {entry['slack']:>7.1f} {entry['arrival']:>8.1f} {entry['levels']:>4} "
              f"{entry['buffers']:>4}  {short(entry['start'], 50)} -> {short(entry['end'], 72)}")
    hold_failing = []
    for delay, ports, net, entry in through.pop("ports"):
        check = "setup" if delay == "max" else "hold"
        print(f"{ports} through {net}, {check}: slack {entry['slack']:.1f}, arrival "
              f"{entry['arrival']:.1f}, {entry['levels']} levels, "
              f"{short(entry['start'], 30)} -> {short(entry['end'], 50)}")
        if delay == "min" and entry["slack"] < 0:
            hold_failing.append(f"{ports} through {net}")
    for entry in through.pop("reg2reg")[1]:
        print(f"register to register: slack {entry['slack']:.1f}, arrival "
              f"{entry['arrival']:.1f}, {entry['levels']} levels, "
              f"{short(entry['start'], 60)} -> {short(entry['end'], 60)}")
    for name, (count, (entry, *_)) in sorted(through.items()):
        print(f"worst path through {name} ({count} cells): slack {entry['slack']:.1f}, "
              f"arrival {entry['arrival']:.1f}, {entry['levels']} levels, "
              f"{short(entry['start'], 40)} -> {short(entry['end'], 60)}")
    if len(paths) < WORST_PATHS:
        raise ReportError(f"{part}: {len(paths)} paths reported, expected {WORST_PATHS}")

    check_copies(part, rtl_registers(synth_dir / part / "rtl_flops.json"),
                 flop_bits(results / "1_2_yosys.v"))
    if hold_failing:
        raise ReportError(f"{part}: hold fails from " + ", ".join(hold_failing))
    print()
    return failing


def main():
    if len(sys.argv) < 3:
        print("usage: report.py SYNTH_DIR PART...", file=sys.stderr)
        return 2
    synth_dir = Path(sys.argv[1])
    failing = 0
    try:
        for part in sys.argv[2:]:
            failing += report_part(synth_dir, part)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1
    if failing:
        print(f"report: {failing} endpoints fail 2.5 ns at the slow corner")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
