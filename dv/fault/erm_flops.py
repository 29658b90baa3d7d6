#!/usr/bin/env python3
"""List every flop and memory word of a design, with paths as Verilator's VPI names them."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

# The lane cells are read once on their own and copied to every instance,
# because reading the 128 LP cells in place took ten minutes and 7.5 GB
SEPARATE = ("erm_cell_lp", "erm_cell_dp")


def fail(text):
    sys.exit(f"erm_flops.py: {text}")


def local_flops(module_name, module):
    widths, bit_wires = {}, {}
    for name, net in module["netnames"].items():
        if not name.startswith("$") and not net.get("hide_name"):
            widths[name] = len(net["bits"])
            for bit in net["bits"]:
                bit_wires.setdefault(bit, []).append(name)

    registers, memories, instances = {}, [], []
    for cell_name, cell in module["cells"].items():
        kind, parameters = cell["type"], cell.get("parameters", {})
        if kind == "$mem_v2":
            memories.append((parameters["MEMID"].lstrip("\\"),
                             *(int(parameters[key], 2) for key in ("OFFSET", "SIZE", "WIDTH"))))
        elif not kind.startswith("$"):
            instances.append((cell_name, kind))
        elif "dff" in kind:
            # Named by its driver, or else by the wire most of its Q bits drive
            name = cell_name[8:] if cell_name.startswith("$driver$") else None
            if name is None:
                votes = [wire for bit in cell["connections"]["Q"] for wire in bit_wires.get(bit, ())]
                if not votes:
                    fail(f"flop {cell_name} of {module_name} drives no named wire")
                name = max(sorted(set(votes)), key=votes.count)

            # Slices driven from separate processes are one packed register
            whole = re.sub(r"\[\d+:\d+\]$", "", name)
            name = whole if whole in widths else name
            registers[name] = widths.get(name, len(cell["connections"]["Q"]))
    return registers, memories, instances


def uncommented(text):
    return re.sub(r"//[^\n]*|/\*.*?\*/", " ", text, flags=re.S)


def port_stub(name, text):
    """The text with the body of module name cut down to its port list, or None without it."""
    module = re.search(rf"^\s*module\s+{name}\b", text, re.M)
    if not module:
        return None
    end = re.compile(r"\bendmodule\b").search(text, module.end())
    opening = re.compile(r"\S").search(text, module.end())
    if opening and opening.group(0) == "#":
        fail(f"{name} declares a parameter, so its instances cannot share one read")
    if not end or not opening or opening.group(0) != "(":
        fail(f"module {name} has no port list to keep")
    depth, position = 0, opening.start()
    for position in range(opening.start(), end.start()):
        depth += {"(": 1, ")": -1}.get(text[position], 0)
        if depth == 0:
            break
    ports = text[opening.start() + 1:position]
    semicolon = re.compile(r"\s*;").match(text, position + 1)
    if depth or not semicolon:
        fail(f"module {name} has no port list to keep")
    if ports.strip() and not re.match(r"\s*(input|output|inout)\b", ports):
        fail(f"module {name} declares its ports in the body, so they cannot be kept alone")
    return text[:semicolon.end()] + "\nendmodule" + text[end.end():]


def read(top, params, blackboxes, sources, includes):
    # Slang elaborates the body of a black box all the same, once per
    # instance, so the black boxes are given to it as their port lists alone.
    # With the full cells the LP flop list (build/fault/lp.flops) took 46 s
    # and 4 GB in yosys.
    with tempfile.TemporaryDirectory(prefix="erm_flops.") as folder:
        stubs = {}
        for name in blackboxes:
            for source in sources:
                text = stubs[source] if source in stubs else uncommented(open(source).read())
                if (stub := port_stub(name, text)) is not None:
                    stubs[source] = stub
                    break
        read_sources = []
        for number, source in enumerate(sources):
            if source in stubs:
                source = os.path.join(folder, f"{number}_{os.path.basename(source)}")
                with open(source, "w") as handle:
                    handle.write(stubs[sources[number]])
            read_sources.append(source)
        return read_netlist(top, params, blackboxes, read_sources, includes)


def read_netlist(top, params, blackboxes, sources, includes):
    script = " ".join(["read_slang --keep-hierarchy"] + [f"--blackboxed-module {name}" for name in blackboxes]
                      + [f"-I {include}" for include in includes] + [f"--top {top}"]
                      + [f"-G {param}" for param in params] + sources)
    script += (f"; hierarchy -top {top}; proc; memory_collect; "
               "select t:$*dff* t:$mem_v2 t:$* %n; write_json -selected")
    result = subprocess.run(["yosys", "-q", "-p", script], env=dict(os.environ, TMPDIR="/tmp"),
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.stderr.write(result.stdout[-4000:] + result.stderr[-4000:])
        fail(f"yosys exited with {result.returncode}")
    try:
        modules = json.loads(result.stdout)["modules"]
    except (ValueError, KeyError):
        fail("yosys wrote no netlist")
    return {name: local_flops(name, module) for name, module in modules.items()
            if not module.get("attributes", {}).get("blackbox")}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", required=True, help="file list (.f)")
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    sources, includes = [], ["rtl"]
    if not os.path.isfile(args.files):
        fail(f"file list {args.files} not found")
    for number, line in enumerate(open(args.files), 1):
        line = line.split("//")[0].strip()
        if line.startswith("+incdir+"):
            includes += [part for part in line[8:].split("+") if part and part not in includes]
        elif line.startswith(("+", "-")):
            fail(f"{args.files}:{number}: option {line} not understood")
        elif line and not line.startswith("#"):
            sources.append(line)
    if not sources:
        fail("no source file in the file lists")
    for param in args.param:
        if not re.match(r"^\w+=\S+$", param):
            fail(f"parameter {param} is not NAME=VALUE")

    # The separate read takes no parameters, so the module must declare none
    registers, memories, separate = {}, [], {}

    def separate_tables(kind):
        if kind not in separate:
            for source in sources:
                if body := re.search(rf"^\s*module\s+{kind}\b.*?^\s*endmodule\b",
                                     re.sub(r"//.*", "", open(source).read()), re.M | re.S):
                    break
            else:
                fail(f"module {kind} not found in the sources")
            if re.search(r"\bparameter\b", body.group(0)):
                fail(f"{kind} declares a parameter, so its instances cannot share one read")
            separate[kind] = read(kind, [], [], sources, includes)
        return separate[kind]

    def expand(tables, module_name, prefix):
        if module_name not in tables:
            fail(f"module {module_name} missing from the Yosys netlist")
        local_registers, local_memories, instances = tables[module_name]
        registers.update({prefix + name: width for name, width in local_registers.items()})
        memories.extend((prefix + memid, *shape) for memid, *shape in local_memories)
        for instance, kind in instances:
            if kind in tables:
                expand(tables, kind, f"{prefix}{instance}.")
            elif kind in SEPARATE:
                expand(separate_tables(kind), kind, f"{prefix}{instance}.")
            else:
                fail(f"instance {prefix}{instance} of {kind} has no netlist")

    blackboxes = [name for name in SEPARATE if name != args.top]
    expand(read(args.top, args.param, blackboxes, sources, includes), args.top, "")

    # Names in natural order, then memory words
    natural = lambda name: [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]
    lines = [f"{name} {registers[name]} flop" for name in sorted(registers, key=natural)]
    for memid, offset, size, width in sorted(memories):
        lines += [f"{memid}[{index}] {width} mem" for index in range(offset, offset + size)]
    if not lines:
        fail("the design has no flop")
    bits = sum(registers.values()) + sum(size * width for _, _, size, width in memories)
    with open(args.out, "w") as handle:
        handle.write(f"# {args.top} {' '.join(args.param)}\n")
        handle.write(f"# {len(registers)} registers, {len(memories)} memories, {bits} bits\n")
        handle.write("\n".join(lines) + "\n")
    print(f"{args.out}: {len(registers)} registers, {len(memories)} memories, {bits} bits")


if __name__ == "__main__":
    main()
