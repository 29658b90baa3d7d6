#!/usr/bin/env python3
"""Summary of the synthesis parts: cells, flops, macros, timing and voted copies."""

import json
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

# Cells per lane cell planned by the architecture, and lanes per part
PLAN_CELLS = {"lp": 8000, "dp": 15000}
CELL_PARTS = {"cell_lp": 1, "cell_dp": 1, "lp_stage": 4, "dp_stage": 1}
WORST_PATHS = 10

FLOP_RE = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO_RE = re.compile(r"^fake(regfile|ram)")
# Lane cells that the full-size tops hold as timing models, by top part
MODEL_CELLS = {"lp_top": ("cell_lp", "erm_cell_lp"), "dp_top": ("cell_dp", "erm_cell_dp")}
# One copy of a voted register: seq_ctl_a_q, slt_rec_b_q, u_vote.vote_c_q, rst_a_meta
COPY_RE = re.compile(r"^(.*_)([abc])(_[A-Za-z]\w*)$")
# Parts whose RTL must hold voted registers
VOTED_PARTS = {"ctl", "lp_top", "dp_top"}
# Lane cell units by the first instance below the cell; residue trees by module
UNITS = {"u_mul": "multiplier", "u_triple": "multiplier", "u_unpack": "unpack",
         "u_unpack_a": "unpack", "u_unpack_b": "unpack", "u_align": "alignment",
         "u_add": "adder", "u_norm": "normalize", "u_round": "rounding", "": "cell side data"}
RESIDUE_MODULES = {"erm_mod3", "erm_mod3_prefix_dp"}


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
            # A module holding only submodules has no cell line
            module = None if header.group(1) == "design hierarchy" else header.group(1)
            modules[module] = {"cells": 0, "types": Counter()}
            in_cells = False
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
    modules.pop(None, None)
    if not modules:
        raise ReportError(f"{path}: no module statistics")
    for name, data in modules.items():
        # Submodule instances are listed after the cell types, drop them
        for kind in list(data["types"]):
            if kind in modules:
                data["types"].pop(kind)
        if sum(data["types"].values()) != data["cells"]:
            raise ReportError(f"{path}: cell types of {name} do not add up")
    return modules


def base_name(module):
    return module.split("$")[0]


def instance_path(module):
    """Instance path below the part's top. Slang names the module of every
    instance after its path (erm_seq$erm_syn_ctl.u_seq), the top has no path."""
    module = module.lstrip("\\")
    if "$" not in module:
        return None
    path = module.split("$", 1)[1]
    return path.split(".", 1)[1] if "." in path else ""


def full_name(path, name):
    return f"{path}.{name}" if path else name


def netlist_flops(netlist):
    """Flop counts per (module, register name), and the bit indices of every
    register by full path, from the mapped netlist."""
    if not netlist.is_file():
        raise ReportError(f"missing {netlist}")
    classes = Counter()
    bits = defaultdict(set)
    tops = set()
    for line in netlist.read_text().splitlines():
        start = re.match(r"^module\s+(\\\S+|\w+)", line)
        if start:
            module = base_name(start.group(1).lstrip("\\"))
            path = instance_path(start.group(1))
            if path is None:
                tops.add(start.group(1))
                path = ""
            continue
        cell = re.match(r"^\s+(\w+)\s+(\\\S+|\w+)\s*\($", line)
        if cell and FLOP_RE.match(cell.group(1)):
            name = cell.group(2).lstrip("\\")
            leaf = re.sub(r"\[\d+\]$", "", re.sub(r"\$.*$", "", name)).split(".")[-1]
            classes[(module, leaf)] += 1
            name = re.sub(r"\$_[A-Z0-9_]+_$", "", name)
            index = re.match(r"^(.*)\[(\d+)\]$", name)
            register, bit = (index.group(1), int(index.group(2))) if index else (name, 0)
            bits[full_name(path, register)].add(bit)
    if len(tops) != 1:
        raise ReportError(f"{netlist}: {len(tops)} modules not named after an instance")
    return classes, bits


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
        raise ReportError(f"{part}: voted copies merged or removed ({len(merged)}): " +
                          "; ".join(merged[:4]) + ("; and more" if len(merged) > 4 else ""))


def cell_units(part, modules):
    """Cells and flops of the lane cell per unit, averaged over the lanes."""
    units = defaultdict(lambda: [0, 0])
    for name, data in modules.items():
        path = instance_path(name) or ""
        if not part.startswith("cell_") and "u_cell" not in path.split("."):
            unit = "stage and held B"
        elif base_name(name) in RESIDUE_MODULES:
            unit = "residue trees"
        else:
            top = path.split("u_cell", 1)[-1].lstrip(".").split(".", 1)[0]
            if top not in UNITS:
                raise ReportError(f"{part}: no unit for instance {path}")
            unit = UNITS[top]
        units[unit][0] += data["cells"]
        units[unit][1] += sum(n for k, n in data["types"].items() if FLOP_RE.match(k))
    lanes = CELL_PARTS[part]
    units["total"] = [sum(entry[i] for entry in units.values()) for i in (0, 1)]
    print(f"{'lane cell unit, per lane':<28} {'cells':>8} {'flops':>7} {'logic':>8}")
    for unit, (cells, flops) in sorted(units.items(), key=lambda item: -item[1][0]):
        print(f"{unit:<28} {cells / lanes:>8.0f} {flops / lanes:>7.0f} "
              f"{(cells - flops) / lanes:>8.0f}")
    cell = units["total"][0] - units.get("stage and held B", [0])[0]
    print(f"lane cell {cell / lanes:.0f} cells, plan {PLAN_CELLS['dp' if 'dp' in part else 'lp']}")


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

    reset = re.search(r"^reset begin, (\d+) asynchronous pins, (\d+) ports$(.*?)^reset end$",
                      text, re.M | re.S)
    if reset is None:
        raise ReportError(f"{path}: reset section missing")
    text = text.replace(reset.group(0), "")
    recovery = re.search(r"^asynchronous\s+(-?[\d.]+)$", reset.group(3), re.M)
    port = re.search(r"^clk\s+(-?[\d.]+)$", reset.group(3), re.M)
    if (recovery is None and "No paths found." not in reset.group(3)) or \
            (port is None) != (reset.group(2) == "0"):
        raise ReportError(f"{path}: reset section not understood")
    reset = (int(reset.group(1)), float(recovery.group(1)) if recovery else None,
             int(reset.group(2)), float(port.group(1)) if port else None)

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
        parse_paths(path, text), through, reset


def parse_paths(path, text):
    paths = []
    for block in re.split(r"^Startpoint: ", text, flags=re.M)[1:]:
        start = block.split("\n", 1)[0].split(" (")[0].strip()
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        arrival = re.search(r"^\s+(-?[\d.]+)\s+data arrival time$", block, re.M)
        slack = re.search(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$", block, re.M)
        if not (end and arrival and slack):
            raise ReportError(f"{path}: cannot parse the path from {start}")
        kinds = [cell.group(1) for row in block.splitlines() if re.match(r"^\s+\d+\s", row)
                 and (cell := re.search(r"/\S+ \((\S+)\)$", row))]
        kinds = [kind for kind in kinds if not (FLOP_RE.match(kind) or MACRO_RE.match(kind))]
        paths.append({"start": start, "end": end.group(1), "arrival": float(arrival.group(1)),
                      "slack": float(slack.group(1)), "levels": len(kinds),
                      "buffers": sum(kind.startswith(("BUF", "INV")) for kind in kinds)})
    if not paths:
        raise ReportError(f"{path}: no timing paths")
    return paths


def short(name, width=58):
    return name if len(name) <= width else "..." + name[-(width - 3):]


def describe(entry, width):
    return (f"slack {entry['slack']:.1f}, arrival {entry['arrival']:.1f}, {entry['levels']} "
            f"levels, {short(entry['start'], width)} -> {short(entry['end'], 60)}")


def report_part(synth_dir, part):
    reports, results = part_dirs(synth_dir, part)
    modules = parse_stat(reports / "synth_stat.txt")
    worst, tns, failing, paths, through, reset = parse_sta(reports / "erm_sta.rpt")
    classes, bits = netlist_flops(results / "1_2_yosys.v")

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
    if sum(classes.values()) != flops:
        raise ReportError(f"{part}: {sum(classes.values())} flops in the netlist, "
                          f"{flops} in the stat")

    print(f"== {part}: {cells} cells, {flops} flops, {macros} macros, "
          f"worst slack {worst:.1f} ps, TNS {tns:.1f} ps, {failing} failing endpoints")
    pins, recovery, ports, port = reset
    print(f"reset: {pins} asynchronous pins and {ports} output ports on unbuffered reset nets, "
          f"recovery, removal and the port paths left to the layout, not counted (worst "
          f"recovery slack {'none' if recovery is None else f'{recovery:.1f} ps'}, worst port "
          f"slack {'none' if port is None else f'{port:.1f} ps'})")
    if part in MODEL_CELLS:
        cell_part, cell_name = MODEL_CELLS[part]
        count = types[cell_name]
        if count == 0:
            raise ReportError(f"{part}: no {cell_name} timing model in the netlist")
        cell_modules = parse_stat(part_dirs(synth_dir, cell_part)[0] / "synth_stat.txt")
        cell_cells = sum(data["cells"] for data in cell_modules.values())
        print(f"{count} instances of {cell_name} timed by its model; with {cell_cells} cells "
              f"each from {cell_part}: {cells - count + count * cell_cells} cells")
    print(f"{'module':<24} {'inst':>4} {'cells':>8} {'flops':>7}")
    for name, (count, module_cells, module_flops) in sorted(per_module.items(),
                                                            key=lambda item: -item[1][1]):
        print(f"{name:<24} {count:>4} {module_cells:>8} {module_flops:>7}")

    print(f"{'largest register groups (module, register)':<62} {'flops':>6}")
    for (module, name), count in classes.most_common(12):
        print(f"{short(module + ' ' + name, 62):<62} {count:>6}")

    if part in CELL_PARTS:
        cell_units(part, modules)

    print(f"{'worst paths':<4} {'slack':>7} {'arrival':>8} {'lvl':>4} {'buf':>4}  start -> end")
    for entry in paths[:WORST_PATHS]:
        print(f"{'':<4} {entry['slack']:>7.1f} {entry['arrival']:>8.1f} {entry['levels']:>4} "
              f"{entry['buffers']:>4}  {short(entry['start'], 50)} -> {short(entry['end'], 72)}")
    hold_failing = []
    for delay, ports, net, entry in through.pop("ports"):
        check = "setup" if delay == "max" else "hold"
        print(f"{ports} through {net}, {check}: {describe(entry, 30)}")
        if delay == "min" and entry["slack"] < 0:
            hold_failing.append(f"{ports} through {net}")
    for entry in through.pop("reg2reg")[1]:
        print(f"register to register: {describe(entry, 60)}")
    for name, (count, (entry, *_)) in sorted(through.items()):
        print(f"worst path through {name} ({count} cells): {describe(entry, 40)}")
    if len(paths) < WORST_PATHS:
        raise ReportError(f"{part}: {len(paths)} paths reported, expected {WORST_PATHS}")

    check_copies(part, rtl_registers(synth_dir / part / "rtl_flops.json"), bits)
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
