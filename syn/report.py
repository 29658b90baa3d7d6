#!/usr/bin/env python3
"""Summary of the synthesis parts: cells, flops, macros, timing and voted copies."""

import json
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

PLAN_CELLS = {"lp": 8000, "dp": 15000}
LANES = {"cell_lp": 1, "cell_dp": 1, "lp_stage": 4, "dp_stage": 1}
MODEL_CELLS = {"lp_top": ("cell_lp", "erm_cell_lp"), "dp_top": ("cell_dp", "erm_cell_dp")}
VOTED_PARTS = {"ctl", "lp_top", "dp_top"}
WORST_PATHS = 10
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO = re.compile(r"^fake(regfile|ram)")
# One copy of a voted register: seq_ctl_a_q, slt_rec_b_q, u_vote.vote_c_q, rst_a_meta
COPY = re.compile(r"^(.*_)([abc])(_[A-Za-z]\w*)$")
UNITS = {"u_mul": "multiplier", "u_triple": "multiplier", "u_unpack": "unpack",
         "u_unpack_a": "unpack", "u_unpack_b": "unpack", "u_align": "alignment",
         "u_add": "adder", "u_norm": "normalize", "u_round": "rounding", "": "cell side data"}


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def instance_path(module):
    """Slang names every module after its instance (erm_seq$erm_ctl.u_seq), the top has no path."""
    module = module.lstrip("\\")
    return module.split("$", 1)[1].partition(".")[2] if "$" in module else None


def joined(path, name):
    return f"{path}.{name}" if path else name


def short(name, width):
    return name if len(name) <= width else "..." + name[-(width - 3):]


def flops(types):
    return sum(count for kind, count in types.items() if FLOP.match(kind))


def parse_stat(path):
    """Cell types of every module in the Yosys stat, without submodules."""
    modules, module, listing = {}, None, False
    for line in read(path).splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        row = re.match(r"^\s+(\d+)\s+\S+\s+(\S+)$", line)
        if header:
            module, listing = (None if header.group(1) == "design hierarchy" else header.group(1)), False
            modules.update({module: [0, Counter()]} if module else {})
        elif module and row and row.group(2) == "cells":
            modules[module][0], listing = int(row.group(1)), True
        elif module and listing and row:
            modules[module][1][row.group(2)] += int(row.group(1))
        elif module and listing and (not line.strip() or line.strip().startswith("Chip area")):
            listing = False
        elif module and listing and not re.match(r"^\s+\d+\s+\S+\s+\S+", line):
            raise ReportError(f"{path}: cannot parse '{line.strip()}'")
    if not modules:
        raise ReportError(f"{path}: no module statistics")
    for name, (cells, types) in modules.items():
        for kind in [kind for kind in types if kind in modules or kind == "submodules"]:
            del types[kind]
        if sum(types.values()) != cells:
            raise ReportError(f"{path}: cell types of {name} do not add up")
    return {name: types for name, (_, types) in modules.items()}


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
        paths.append({"start": start, "end": end.group(1), "arrival": float(arrival.group(1)),
                      "slack": float(slack.group(1)),
                      "levels": sum(not (FLOP.match(kind) or MACRO.match(kind)) for kind in kinds)})
    if not paths:
        raise ReportError(f"{path}: no timing paths")
    return paths


def parse_sta(path):
    text = read(path)
    figures = [re.search(rf"^{name} (\S+)$", text, re.M)
               for name in ("worst slack max", "tns max", "violating endpoints")]
    if not all(figures):
        raise ReportError(f"{path}: worst slack, tns or violator count missing")

    # Each section is cut out, and the paths left over are the worst ones
    def take(pattern, needed=True):
        nonlocal text
        found = list(re.finditer(pattern, text, re.M | re.S))
        if needed and not found:
            raise ReportError(f"{path}: section '{pattern.split(' ')[0].strip('^')}' missing")
        text = re.sub(pattern, "", text, flags=re.M | re.S)
        return found[0] if needed else found

    setup = take(r"^check_setup begin$(.*?)^check_setup end$").group(1).strip()
    if setup:
        raise ReportError(f"{path}: check_setup reports {setup}")
    reset = take(r"^reset begin, (\d+) asynchronous pins, (\d+) ports$(.*?)^reset end$")
    recovery = re.search(r"^asynchronous\s+(-?[\d.]+)$", reset.group(3), re.M)
    port = re.search(r"^clk\s+(-?[\d.]+)$", reset.group(3), re.M)
    if (not recovery and "No paths found." not in reset.group(3)) or \
            (port is None) != (reset.group(2) == "0"):
        raise ReportError(f"{path}: reset section not understood")
    internal = take(r"^reg2reg begin$(.*?)^reg2reg end$").group(1)
    ports = [(*match.group(1, 2, 3), parse_paths(path, match.group(4))[0]) for match in
             take(r"^port (max|min) (\S+) (\S+) begin$(.*?)^port \1 \2 \3 end$", False)]
    through = {match.group(1): (int(match.group(2)), parse_paths(path, match.group(3))[0]) for match in
               take(r"^through (\S+) begin, (\d+) cells$(.*?)^through \1 end$", False)}
    return {"worst": float(figures[0].group(1)), "tns": float(figures[1].group(1)),
            "failing": int(figures[2].group(1)), "paths": parse_paths(path, text),
            "reg2reg": parse_paths(path, internal), "ports": ports, "through": through,
            "reset": (int(reset.group(1)), recovery and float(recovery.group(1)),
                      int(reset.group(2)), port and float(port.group(1)))}


def netlist_flops(netlist):
    """Flops per (module, register) and the bit indices of every register by full path."""
    groups, bits, tops, module, path = Counter(), defaultdict(set), set(), None, ""
    for line in read(netlist).splitlines():
        start = re.match(r"^module\s+(\\\S+|\w+)", line)
        cell = re.match(r"^\s+(\w+)\s+(\\\S+|\w+)\s*\($", line)
        if start:
            module, path = start.group(1).lstrip("\\").split("$")[0], instance_path(start.group(1))
            if path is None:
                tops.add(start.group(1))
                path = ""
        elif cell and FLOP.match(cell.group(1)):
            name = cell.group(2).lstrip("\\")
            groups[module, re.sub(r"\[\d+\]$", "", re.sub(r"\$.*$", "", name)).split(".")[-1]] += 1
            name = re.sub(r"\$_[A-Z0-9_]+_$", "", name)
            index = re.match(r"^(.*)\[(\d+)\]$", name)
            register, bit = (index.group(1), int(index.group(2))) if index else (name, 0)
            bits[joined(path, register)].add(bit)
    if len(tops) != 1:
        raise ReportError(f"{netlist}: {len(tops)} modules not named after an instance")
    return groups, bits


def rtl_registers(path):
    """Width and lowest index of every register of the RTL that synthesis started from."""
    registers, tops = {}, 0
    for module_name, module in json.loads(read(path))["modules"].items():
        module_path = instance_path(module_name)
        tops += module_path is None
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
            registers[joined(module_path or "", name)] = (len(net["bits"]), net.get("offset", 0))
    if tops > 1:
        raise ReportError(f"{path}: {tops} modules with flops not named after an instance")
    return registers


def check_copies(part, registers, bits):
    """Each copy X_a_Y, X_b_Y, X_c_Y of a voted register keeps a flop for every bit."""
    groups = defaultdict(dict)
    for name, shape in registers.items():
        match = COPY.match(name)
        if match:
            groups[match.group(1) + "*" + match.group(3)][match.group(2)] = (name, shape)
    triples = sorted((key, copies) for key, copies in groups.items() if len(copies) == 3)
    if not triples and part in VOTED_PARTS:
        raise ReportError(f"{part}: no voted register found in the RTL")
    if not triples:
        return print("voted copies: none in the RTL of this part")
    rows, merged = [], []
    for key, copies in triples:
        if len({shape for _, shape in copies.values()}) != 1:
            raise ReportError(f"{part}: the copies of {key} differ in the RTL")
        width, offset = copies["a"][1]
        expected = set(range(offset, offset + width))
        kept = {letter: bits.get(copies[letter][0], set()) for letter in "abc"}
        merged += [f"{copies[letter][0]} keeps {len(kept[letter] & expected)} of {width} bits"
                   for letter in "abc" if kept[letter] != expected]
        rows.append((key, width, [len(kept[letter] & expected) for letter in "abc"]))
    print(f"voted copies: {len(rows)} registers of {sum(row[1] for row in rows)} bits, "
          "netlist flops per copy")
    print(f"{'register':<52} {'bits':>5} {'a':>5} {'b':>5} {'c':>5}")
    for key, width, counts in rows:
        print(f"{short(key, 52):<52} {width:>5} " + " ".join(f"{n:>5}" for n in counts))
    if merged:
        raise ReportError(f"{part}: voted copies merged or removed ({len(merged)}): "
                          + "; ".join(merged[:4]) + ("; and more" if len(merged) > 4 else ""))


def cell_units(part, modules):
    """Cells and flops of the lane cell per unit, averaged over the lanes."""
    units = defaultdict(lambda: [0, 0])
    for name, types in modules.items():
        path = instance_path(name) or ""
        if not part.startswith("cell_") and "u_cell" not in path.split("."):
            unit = "stage and held B"
        elif name.lstrip("\\").split("$")[0] in ("erm_mod3", "erm_mod3_prefix_dp"):
            unit = "residue trees"
        else:
            unit = UNITS.get(path.split("u_cell", 1)[-1].lstrip(".").split(".", 1)[0])
            if unit is None:
                raise ReportError(f"{part}: no unit for instance {path}")
        units[unit][0] += sum(types.values())
        units[unit][1] += flops(types)
    lanes = LANES[part]
    units["total"] = [sum(entry[i] for entry in units.values()) for i in (0, 1)]
    print(f"{'lane cell unit, per lane':<28} {'cells':>8} {'flops':>7} {'logic':>8}")
    for unit, (cells, count) in sorted(units.items(), key=lambda item: -item[1][0]):
        print(f"{unit:<28} {cells / lanes:>8.0f} {count / lanes:>7.0f} {(cells - count) / lanes:>8.0f}")
    cell = units["total"][0] - units.get("stage and held B", [0])[0]
    print(f"lane cell {cell / lanes:.0f} cells, plan {PLAN_CELLS['dp' if 'dp' in part else 'lp']}")


def describe(entry, width):
    return (f"slack {entry['slack']:.1f}, arrival {entry['arrival']:.1f}, {entry['levels']} "
            f"levels, {short(entry['start'], width)} -> {short(entry['end'], 60)}")


def report_part(synth_dir, part):
    leaf = Path("asap7") / f"erm_{part}" / "base"
    reports, results = synth_dir / part / "reports" / leaf, synth_dir / part / "results" / leaf
    modules = parse_stat(reports / "synth_stat.txt")
    sta = parse_sta(reports / "erm_sta.rpt")
    groups, bits = netlist_flops(results / "1_2_yosys.v")
    types = sum(modules.values(), Counter())
    cells = sum(types.values())
    if sum(groups.values()) != flops(types):
        raise ReportError(f"{part}: {sum(groups.values())} flops in the netlist, "
                          f"{flops(types)} in the stat")

    print(f"== {part}: {cells} cells, {flops(types)} flops, "
          f"{sum(n for k, n in types.items() if MACRO.match(k))} macros, "
          f"worst slack {sta['worst']:.1f} ps, TNS {sta['tns']:.1f} ps, "
          f"{sta['failing']} failing endpoints")
    pins, recovery, ports, port = sta["reset"]
    print(f"reset: {pins} asynchronous pins and {ports} output ports on unbuffered reset nets, "
          f"recovery, removal and the port paths left to the layout, not counted (worst "
          f"recovery slack {'none' if recovery is None else f'{recovery:.1f} ps'}, worst port "
          f"slack {'none' if port is None else f'{port:.1f} ps'})")
    if part in MODEL_CELLS:
        cell_part, cell_name = MODEL_CELLS[part]
        if types[cell_name] == 0:
            raise ReportError(f"{part}: no {cell_name} timing model in the netlist")
        cell_cells = sum(sum(t.values()) for t in parse_stat(
            synth_dir / cell_part / "reports" / "asap7" / f"erm_{cell_part}" / "base"
            / "synth_stat.txt").values())
        print(f"{types[cell_name]} instances of {cell_name} timed by its model; with {cell_cells} "
              f"cells each from {cell_part}: {cells - types[cell_name] + types[cell_name] * cell_cells} cells")

    per_module = defaultdict(lambda: [0, 0, 0])
    for name, module_types in modules.items():
        entry = per_module[name.split("$")[0]]
        entry[:] = entry[0] + 1, entry[1] + sum(module_types.values()), entry[2] + flops(module_types)
    print(f"{'module':<24} {'inst':>4} {'cells':>8} {'flops':>7}")
    for name, (count, module_cells, module_flops) in sorted(per_module.items(), key=lambda item: -item[1][1]):
        print(f"{name:<24} {count:>4} {module_cells:>8} {module_flops:>7}")
    print(f"{'largest register groups (module, register)':<62} {'flops':>6}")
    for (module, name), count in groups.most_common(12):
        print(f"{short(module + ' ' + name, 62):<62} {count:>6}")
    if part in LANES:
        cell_units(part, modules)

    print(f"{'worst paths':<4} {'slack':>7} {'arrival':>8} {'lvl':>4}  start -> end")
    for entry in sta["paths"][:WORST_PATHS]:
        print(f"{'':<4} {entry['slack']:>7.1f} {entry['arrival']:>8.1f} {entry['levels']:>4}  "
              f"{short(entry['start'], 50)} -> {short(entry['end'], 72)}")
    for delay, names, net, entry in sta["ports"]:
        print(f"{names} through {net}, {'setup' if delay == 'max' else 'hold'}: {describe(entry, 30)}")
    for entry in sta["reg2reg"]:
        print(f"register to register: {describe(entry, 60)}")
    for name, (count, entry) in sorted(sta["through"].items()):
        print(f"worst path through {name} ({count} cells): {describe(entry, 40)}")
    if len(sta["paths"]) < WORST_PATHS:
        raise ReportError(f"{part}: {len(sta['paths'])} paths reported, expected {WORST_PATHS}")

    check_copies(part, rtl_registers(synth_dir / part / "rtl_flops.json"), bits)
    hold_failing = [f"{names} through {net}" for delay, names, net, entry in sta["ports"]
                    if delay == "min" and entry["slack"] < 0]
    if hold_failing:
        raise ReportError(f"{part}: hold fails from " + ", ".join(hold_failing))
    print()
    return sta["failing"]


def main():
    if len(sys.argv) < 3:
        print("usage: report.py SYNTH_DIR PART...", file=sys.stderr)
        return 2
    try:
        failing = sum(report_part(Path(sys.argv[1]), part) for part in sys.argv[2:])
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1
    if failing:
        print(f"report: {failing} endpoints fail 2.5 ns at the slow corner")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
