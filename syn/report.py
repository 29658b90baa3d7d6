#!/usr/bin/env python3
"""Cells, flops, timing and voted copies of the synthesis parts."""

import json
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

PLAN_CELLS = {"lp": 8000, "dp": 15000}
LANES = {"cell_lp": 1, "cell_dp": 1, "lp_stage": 4, "dp_stage": 1}
MODEL_CELLS = {"lp_top": ("cell_lp", "erm_cell_lp"), "dp_top": ("cell_dp", "erm_cell_dp")}
VOTED_PARTS = {"ctl", "lp_top", "dp_top"}
CUT_PARTS = {"ctl", "lp_stage", "dp_stage"}
WORST_PATHS = 10
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO = re.compile(r"^fake(regfile|ram)")
# One copy of a voted register: seq_ctl_a_q, slt_rec_b_q, u_vote.vote_c_q, rst_a_meta
COPY = re.compile(r"^(.*_)([abc])(_[A-Za-z]\w*)$")
UNITS = {"u_mul": "multiplier", "u_triple": "multiplier", "u_unpack": "unpack",
         "u_unpack_a": "unpack", "u_unpack_b": "unpack", "u_align": "alignment",
         "u_add": "adder", "u_norm": "normalize", "u_round": "rounding", "": "cell side data"}


def fail(text):
    sys.stdout.flush()
    sys.exit(f"report: {text}")


def read(path):
    return path.read_text(errors="replace") if path.is_file() else fail(f"missing {path}")


def instance_path(module):
    # Slang names a module after its instance (erm_seq$erm_ctl.u_seq), and the top has no path
    return module.lstrip("\\").split("$", 1)[1].partition(".")[2] if "$" in module else ""


def short(name, width):
    return name if len(name) <= width else "..." + name[-(width - 3):]


def flops(types):
    return sum(count for kind, count in types.items() if FLOP.match(kind))


def parse_stat(path):
    modules, types, listing = {}, None, False
    for line in read(path).splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        row = re.match(r"^\s+(\d+)\s+\S+\s+(\S+)$", line)
        if header:
            types, listing = None, False
            if header.group(1) != "design hierarchy":
                types = modules[header.group(1)] = Counter()
        elif types is not None and row and row.group(2) == "cells":
            types["cells"], listing = int(row.group(1)), True
        elif types is None or not listing:
            continue
        elif row:
            types[row.group(2)] += int(row.group(1))
        elif not line.strip() or line.strip().startswith("Chip area"):
            listing = False
        elif not re.match(r"^\s+\d+\s+\S+\s+\S+", line):
            fail(f"{path}: cannot parse '{line.strip()}'")
    if not modules:
        fail(f"{path}: no module statistics")

    # Submodules are counted in their own entries
    for name, types in modules.items():
        cells = types.pop("cells", 0)
        for kind in [kind for kind in types if kind in modules or kind == "submodules"]:
            del types[kind]
        if sum(types.values()) != cells:
            fail(f"{path}: cell types of {name} do not add up")
    return modules


def parse_paths(path, text):
    paths = []
    for block in re.split(r"^Startpoint: ", text, flags=re.M)[1:]:
        start = block.split("\n", 1)[0].split(" (")[0].strip()
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        arrival = re.search(r"^\s+(-?[\d.]+)\s+data arrival time$", block, re.M)
        slack = re.search(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$", block, re.M)
        if not (end and arrival and slack):
            fail(f"{path}: cannot parse the path from {start}")
        kinds = re.findall(r"^[ \t]+\d+[ \t].*/\S+ \((\S+)\)$", block, re.M)
        paths.append({"start": start, "end": end.group(1), "arrival": float(arrival.group(1)),
                      "slack": float(slack.group(1)), "text": "Startpoint: " + block.rstrip(),
                      "levels": sum(not (FLOP.match(kind) or MACRO.match(kind)) for kind in kinds)})
    if not paths:
        fail(f"{path}: no timing paths")
    return paths


def parse_sta(path):
    text = read(path)
    figures = [re.search(rf"^{name} (\S+)$", text, re.M)
               for name in ("worst slack max", "tns max", "violating endpoints")]
    if not all(figures):
        fail(f"{path}: worst slack, tns or violator count missing")

    # Each section is cut out, and the paths left over are the worst ones
    def take(pattern, needed=True):
        nonlocal text
        found = list(re.finditer(pattern, text, re.M | re.S))
        if needed and not found:
            fail(f"{path}: section '{pattern.split(' ')[0].strip('^')}' missing")
        text = re.sub(pattern, "", text, flags=re.M | re.S)
        return found[0] if needed else found

    setup = take(r"^check_setup begin$(.*?)^check_setup end$").group(1).strip()
    if setup:
        fail(f"{path}: check_setup reports {setup}")
    reset = take(r"^reset begin, (\d+) asynchronous pins, (\d+) ports$(.*?)^reset end$")
    recovery = re.search(r"^asynchronous\s+(-?[\d.]+)$", reset.group(3), re.M)
    port = re.search(r"^clk\s+(-?[\d.]+)$", reset.group(3), re.M)
    if (not recovery and "No paths found." not in reset.group(3)) or (port is None) != (reset.group(2) == "0"):
        fail(f"{path}: reset section not understood")
    internal = take(r"^reg2reg begin$(.*?)^reg2reg end$").group(1)
    cuts = {side: take(rf"^cut {side} begin, (\d+) ports$(.*?)^cut {side} end$").groups()
            for side in ("from", "to")}
    ports = [(*match.group(1, 2, 3), parse_paths(path, match.group(4))[0]) for match in
             take(r"^port (max|min) (\S+) (\S+) begin$(.*?)^port \1 \2 \3 end$", False)]
    through = {match.group(1): (int(match.group(2)), parse_paths(path, match.group(3))[0]) for match in
               take(r"^through (\S+) begin, (\d+) cells$(.*?)^through \1 end$", False)}
    return {"worst": float(figures[0].group(1)), "tns": float(figures[1].group(1)),
            "failing": int(figures[2].group(1)), "paths": parse_paths(path, text),
            "reg2reg": parse_paths(path, internal), "ports": ports, "through": through,
            "cuts": {side: (int(count), body.strip() and parse_paths(path, body))
                     for side, (count, body) in cuts.items()},
            "reset": (int(reset.group(1)), recovery and float(recovery.group(1)),
                      int(reset.group(2)), port and float(port.group(1)))}


def netlist_flops(netlist):
    # Flops per (module, register), and the bits of every register by its full path
    groups, bits, tops, module, path = Counter(), defaultdict(set), set(), None, ""
    for line in read(netlist).splitlines():
        start = re.match(r"^module\s+(\\\S+|\w+)", line)
        cell = re.match(r"^\s+(\w+)\s+(\\\S+|\w+)\s*\($", line)
        if start:
            module, path = start.group(1).lstrip("\\").split("$")[0], instance_path(start.group(1))
            tops.update([start.group(1)] if "$" not in start.group(1) else [])
        elif cell and FLOP.match(cell.group(1)):
            name = cell.group(2).lstrip("\\")
            groups[module, re.sub(r"\[\d+\]$", "", re.sub(r"\$.*$", "", name)).split(".")[-1]] += 1
            register, _, bit = re.match(r"^(.*?)(\[(\d+)\])?$", re.sub(r"\$_[A-Z0-9_]+_$", "", name)).groups()
            bits[f"{path}.{register}".lstrip(".")].add(int(bit or 0))
    if len(tops) != 1:
        fail(f"{netlist}: {len(tops)} modules not named after an instance")
    return groups, bits


def rtl_registers(path):
    # Width and lowest index of every register of the RTL that synthesis started from
    try:
        modules, registers = json.loads(read(path))["modules"], {}
    except (ValueError, KeyError) as error:
        fail(f"{path}: not a Yosys netlist ({error})")
    for module_name, module in modules.items():
        # The first net of a bit names it
        wires = {bit: (name, net) for name, net in reversed(module["netnames"].items()) for bit in net["bits"]}
        for cell_name, cell in module["cells"].items():
            q = cell["connections"]["Q"]
            if cell_name.startswith("$driver$"):
                name = re.sub(r"\[\d+(:\d+)?\]$", "", cell_name[len("$driver$"):])
                net = module["netnames"].get(name, {"bits": q})
            else:
                name, net = wires.get(q[0], (None, None))
            if net is None:
                fail(f"{path}: flop {cell_name} in {module_name} has no register")
            register = f"{instance_path(module_name)}.{name}".lstrip(".")
            registers[register] = len(net["bits"]), net.get("offset", 0)
    if (tops := sum("$" not in name for name in modules)) > 1:
        fail(f"{path}: {tops} modules with flops not named after an instance")
    return registers


def check_copies(part, registers, bits):
    groups = defaultdict(dict)
    for name, shape in registers.items():
        if match := COPY.match(name):
            groups[match.group(1) + "*" + match.group(3)][match.group(2)] = (name, shape)
    triples = sorted((key, copies) for key, copies in groups.items() if len(copies) == 3)
    if not triples and part in VOTED_PARTS:
        fail(f"{part}: no voted register found in the RTL")
    if not triples:
        return print("voted copies: none in the RTL of this part")

    for key, copies in triples:
        if len({shape for _, shape in copies.values()}) != 1:
            fail(f"{part}: the copies of {key} differ in the RTL")

    # Every copy must keep a flop for every bit of the RTL register
    print(f"voted copies: {len(triples)} registers of {sum(c['a'][1][0] for _, c in triples)} bits, "
          "netlist flops per copy")
    print(f"{'register':<52} {'bits':>5} {'a':>5} {'b':>5} {'c':>5}")
    merged = []
    for key, copies in triples:
        width, offset = copies["a"][1]
        expected = set(range(offset, offset + width))
        kept = {copies[letter][0]: bits.get(copies[letter][0], set()) for letter in "abc"}
        merged += [f"{name} keeps {len(found & expected)} of {width} bits"
                   for name, found in kept.items() if found != expected]
        counts = " ".join(f"{len(found & expected):>5}" for found in kept.values())
        print(f"{short(key, 52):<52} {width:>5} {counts}")
    if merged:
        fail(f"{part}: voted copies merged or removed ({len(merged)}): "
             + "; ".join(merged[:4]) + ("; and more" if len(merged) > 4 else ""))


def cell_units(part, modules):
    units = defaultdict(lambda: [0, 0])
    for name, types in modules.items():
        path = instance_path(name)
        if not part.startswith("cell_") and "u_cell" not in path.split("."):
            unit = "stage and held B"
        elif name.lstrip("\\").split("$")[0] in ("erm_mod3", "erm_mod3_prefix_dp"):
            unit = "residue trees"
        elif (unit := UNITS.get(path.split("u_cell", 1)[-1].lstrip(".").split(".", 1)[0])) is None:
            fail(f"{part}: no unit for instance {path}")
        units[unit][0] += sum(types.values())
        units[unit][1] += flops(types)

    # Per lane, to compare with the plan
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
    def flow_file(part, kind, name):
        return synth_dir / part / kind / "asap7" / f"erm_{part}" / "base" / name

    modules = parse_stat(flow_file(part, "reports", "synth_stat.txt"))
    sta = parse_sta(flow_file(part, "reports", "erm_sta.rpt"))
    groups, bits = netlist_flops(flow_file(part, "results", "1_2_yosys.v"))
    types = sum(modules.values(), Counter())
    cells = sum(types.values())
    if sum(groups.values()) != flops(types):
        fail(f"{part}: {sum(groups.values())} flops in the netlist, {flops(types)} in the stat")

    # Totals and reset
    macros = sum(count for kind, count in types.items() if MACRO.match(kind))
    print(f"== {part}: {cells} cells, {flops(types)} flops, {macros} macros, "
          f"worst slack {sta['worst']:.1f} ps, TNS {sta['tns']:.1f} ps, {sta['failing']} failing endpoints")
    if macros and (part.startswith("cell_") or part.endswith("_stage")):
        fail(f"{part}: {macros} macros, the held B store and the cells must stay in flops")
    pins, recovery, ports, port = sta["reset"]
    recovery, port = ("none" if value is None else f"{value:.1f} ps" for value in (recovery, port))
    print(f"reset: {pins} asynchronous pins and {ports} output ports on unbuffered reset nets, recovery, "
          f"removal and the port paths left to the layout, not counted (worst recovery slack {recovery}, "
          f"worst port slack {port})")
    if part in MODEL_CELLS:
        cell_part, cell_name = MODEL_CELLS[part]
        if types[cell_name] == 0:
            fail(f"{part}: no {cell_name} timing model in the netlist")
        count = types[cell_name]
        cell_stat = parse_stat(flow_file(cell_part, "reports", "synth_stat.txt"))
        each = sum(sum(t.values()) for t in cell_stat.values())
        print(f"{count} instances of {cell_name} timed by its model; with {each} cells each from {cell_part}: "
              f"{cells - count + count * each} cells")

    # Modules, registers and lane cell units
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

    # Paths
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
        fail(f"{part}: {len(sta['paths'])} paths reported, expected {WORST_PATHS}")

    # Cut paths between layout parts
    cut_failing = 0
    for side, kind in (("from", "input"), ("to", "output")):
        count, paths = sta["cuts"][side]
        if count and not paths:
            fail(f"{part}: {count} cut {kind}s and no path {side} them")
        if part in CUT_PARTS and not count:
            fail(f"{part}: no cut {kind} found by its port delay")
        if not count:
            print(f"cut {kind}s: none")
            continue
        entry = min(paths, key=lambda entry: entry["slack"])
        print(f"cut {kind}s: {count}, worst setup {side} them: {describe(entry, 60)}")
        if entry["slack"] < 0:
            cut_failing += 1
            print(entry["text"])

    check_copies(part, rtl_registers(synth_dir / part / "rtl_flops.json"), bits)
    hold_failing = [f"{names} through {net}" for delay, names, net, entry in sta["ports"]
                    if delay == "min" and entry["slack"] < 0]
    if hold_failing:
        fail(f"{part}: hold fails from " + ", ".join(hold_failing))
    print()
    return max(sta["failing"], cut_failing)


if len(sys.argv) < 3:
    print("usage: report.py SYNTH_DIR PART...", file=sys.stderr)
    sys.exit(2)
failing = sum(report_part(Path(sys.argv[1]), part) for part in sys.argv[2:])
if failing:
    print(f"report: {failing} endpoints fail 2.5 ns at the slow corner")
sys.exit(1 if failing else 0)
