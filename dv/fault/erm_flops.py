#!/usr/bin/env python3
"""List every flop and memory word of a design, with paths as Verilator's VPI names them."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

SLICE = re.compile(r"^(.*)\[(\d+):(\d+)\]$")

# Modules instantiated many times with the same parameters. Each one is read
# once on its own and its flops are copied to every instance, because reading
# the 128 LP cells in place took ten minutes and 7.5 GB.
SEPARATE = ("erm_cell_lp", "erm_cell_dp")


def fail(text):
    print(f"erm_flops.py: {text}", file=sys.stderr)
    sys.exit(1)


def read_file_list(path, sources, includes):
    if not os.path.isfile(path):
        fail(f"file list {path} not found")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("//")[0].strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("+incdir+"):
                includes.extend(part for part in line[len("+incdir+"):].split("+") if part)
            elif line.startswith("-f "):
                read_file_list(line[3:].strip(), sources, includes)
            elif line.startswith(("+", "-")):
                fail(f"{path}:{number}: option {line} not understood")
            else:
                sources.append(line)


def run_yosys(sources, includes, top, params, blackboxes, json_path, yosys):
    include_args = " ".join(f"-I {folder}" for folder in includes)
    param_args = " ".join(f"-G {param}" for param in params)
    blackbox_args = " ".join(f"--blackboxed-module {name}" for name in blackboxes)
    script = (
        f"read_slang --keep-hierarchy {blackbox_args} {include_args} --top {top} {param_args} "
        f"{' '.join(sources)}; hierarchy -top {top}; proc; memory_collect; "
        f"select t:$*dff* t:$mem_v2 t:$* %n; write_json -selected {json_path}"
    )
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run([yosys, "-q", "-p", script], env=env, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stderr.write(result.stdout[-4000:] + result.stderr[-4000:])
        fail(f"yosys exited with {result.returncode}")
    if not os.path.isfile(json_path):
        fail("yosys wrote no netlist")
    with open(json_path) as handle:
        return json.load(handle)["modules"]


def public(name):
    return not name.startswith("$")


def register_name(cell_name, cell, bit_wires):
    """Name of the register a flop cell drives, taken from its driver name or from its Q wire."""
    if cell_name.startswith("$driver$"):
        return cell_name[len("$driver$"):]
    votes = {}
    for bit in cell["connections"]["Q"]:
        for wire in bit_wires.get(bit, ()):
            votes[wire] = votes.get(wire, 0) + 1
    if not votes:
        return None
    return max(sorted(votes), key=lambda wire: votes[wire])


def local_flops(module_name, module):
    """Registers, memories and instances of one module, named within it."""
    wire_width = {}
    bit_wires = {}
    for name, net in module["netnames"].items():
        if not public(name) or net.get("hide_name"):
            continue
        wire_width[name] = len(net["bits"])
        for bit in net["bits"]:
            if isinstance(bit, int):
                bit_wires.setdefault(bit, []).append(name)

    registers = {}
    memories = []
    instances = []
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        if kind == "$mem_v2":
            parameters = cell["parameters"]
            memid = parameters["MEMID"].lstrip("\\")
            size = int(parameters["SIZE"], 2)
            width = int(parameters["WIDTH"], 2)
            offset = int(parameters["OFFSET"], 2)
            memories.append((memid, offset, size, width))
            continue
        if not kind.startswith("$"):
            instances.append((cell_name, kind, cell.get("parameters", {})))
            continue
        if "dff" not in kind:
            continue
        name = register_name(cell_name, cell, bit_wires)
        if name is None:
            fail(f"flop {cell_name} of {module_name} drives no named wire")
        width = len(cell["connections"]["Q"])

        # Slices driven from separate processes are one packed register
        slice_match = SLICE.match(name)
        if slice_match and slice_match.group(1) in wire_width:
            name = slice_match.group(1)
        if name in wire_width:
            width = wire_width[name]
        registers[name] = width
    return registers, memories, instances


class Design:
    def __init__(self, sources, includes, yosys, folder):
        self.sources = sources
        self.includes = includes
        self.yosys = yosys
        self.folder = folder
        self.separate = {}

    def read(self, top, params, blackboxes):
        json_path = os.path.join(self.folder, f"{top}.json")
        modules = run_yosys(self.sources, self.includes, top, params, blackboxes, json_path,
                            self.yosys)
        os.remove(json_path)
        if top not in modules:
            fail(f"top module {top} missing from the Yosys netlist")
        tables = {}
        for name, module in modules.items():
            if module.get("attributes", {}).get("blackbox"):
                continue
            tables[name] = local_flops(name, module)
        return tables

    def declares_parameters(self, kind):
        header = re.compile(rf"^\s*module\s+{kind}\b")
        for source in self.sources:
            with open(source) as handle:
                lines = handle.read().splitlines()
            for number, line in enumerate(lines):
                if header.match(line):
                    body = []
                    for text in lines[number:]:
                        body.append(text.split("//")[0])
                        if re.match(r"^\s*endmodule\b", text):
                            break
                    return re.search(r"\bparameter\b", "\n".join(body)) is not None
        fail(f"module {kind} not found in the sources")

    def separate_tables(self, kind, parameters):
        """Tables of a separate module, read once.

        Yosys lists the localparams of a black-box instance as its parameters,
        so they cannot be passed back. The module must therefore declare no
        parameter, and every instance must show the same set.
        """
        if kind not in self.separate:
            if self.declares_parameters(kind):
                fail(f"{kind} declares a parameter, so its instances cannot share one read")
            self.separate[kind] = (parameters, self.read(kind, [], []))
        first, tables = self.separate[kind]
        if parameters != first:
            fail(f"instances of {kind} differ in their parameters")
        return tables

    def expand(self, tables, module_name, prefix, registers, memories, depth=0):
        if depth > 64:
            fail(f"instance tree deeper than 64 at {prefix}")
        if module_name not in tables:
            fail(f"module {module_name} missing from the Yosys netlist")
        local_registers, local_memories, instances = tables[module_name]
        for name, width in local_registers.items():
            registers[prefix + name] = width
        for memid, offset, size, width in local_memories:
            memories.append((prefix + memid, offset, size, width))
        for instance, kind, parameters in instances:
            path = f"{prefix}{instance}."
            if kind in tables:
                self.expand(tables, kind, path, registers, memories, depth + 1)
            elif kind in SEPARATE:
                cell_tables = self.separate_tables(kind, parameters)
                self.expand(cell_tables, kind, path, registers, memories, depth + 1)
            else:
                fail(f"instance {path[:-1]} of {kind} has no netlist")


def sort_key(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", action="append", required=True, help="file list (.f)")
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--out", required=True)
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    sources = []
    includes = ["rtl"]
    for file_list in args.files:
        read_file_list(file_list, sources, includes)
    if not sources:
        fail("no source file in the file lists")
    for param in args.param:
        if not re.match(r"^\w+=\S+$", param):
            fail(f"parameter {param} is not NAME=VALUE")

    registers = {}
    memories = []
    with tempfile.TemporaryDirectory(dir="/tmp") as folder:
        design = Design(sources, list(dict.fromkeys(includes)), args.yosys, folder)
        blackboxes = [name for name in SEPARATE if name != args.top]
        tables = design.read(args.top, args.param, blackboxes)
        design.expand(tables, args.top, "", registers, memories)

    lines = [f"{name} {registers[name]} flop" for name in sorted(registers, key=sort_key)]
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
