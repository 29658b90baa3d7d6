#!/usr/bin/env python3
"""List every flop and memory word of a design, with paths as Verilator's VPI names them."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

# The LP cells are read once on their own and copied to every instance,
# because reading the 128 of them in place took ten minutes and 7.5 GB
SEPARATE = ("erm_cell_lp", "erm_cell_dp")


def fail(text):
    sys.exit(f"erm_flops.py: {text}")


def read_file_list(path, sources, includes):
    if not os.path.isfile(path):
        fail(f"file list {path} not found")
    for number, line in enumerate(open(path), 1):
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            includes += [part for part in line[8:].split("+") if part]
        elif line.startswith("-f "):
            read_file_list(line[3:].strip(), sources, includes)
        elif line.startswith(("+", "-")):
            fail(f"{path}:{number}: option {line} not understood")
        else:
            sources.append(line)


def local_flops(module_name, module):
    """Registers, memories and instances of one module, named within it."""
    widths, bit_wires = {}, {}
    for name, net in module["netnames"].items():
        if name.startswith("$") or net.get("hide_name"):
            continue
        widths[name] = len(net["bits"])
        for bit in net["bits"]:
            if isinstance(bit, int):
                bit_wires.setdefault(bit, []).append(name)

    registers, memories, instances = {}, [], []
    for cell_name, cell in module["cells"].items():
        kind, parameters = cell["type"], cell.get("parameters", {})
        if kind == "$mem_v2":
            memories.append((parameters["MEMID"].lstrip("\\"),
                             *(int(parameters[key], 2) for key in ("OFFSET", "SIZE", "WIDTH"))))
        elif not kind.startswith("$"):
            instances.append((cell_name, kind, parameters))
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


class Design:
    def __init__(self, sources, includes, folder):
        self.sources, self.includes, self.folder, self.separate = sources, includes, folder, {}

    def read(self, top, params, blackboxes):
        json_path = os.path.join(self.folder, f"{top}.json")
        script = " ".join(["read_slang --keep-hierarchy"]
                          + [f"--blackboxed-module {name}" for name in blackboxes]
                          + [f"-I {folder}" for folder in self.includes] + [f"--top {top}"]
                          + [f"-G {param}" for param in params] + self.sources)
        script += (f"; hierarchy -top {top}; proc; memory_collect; "
                   f"select t:$*dff* t:$mem_v2 t:$* %n; write_json -selected {json_path}")
        result = subprocess.run(["yosys", "-q", "-p", script], env=dict(os.environ, TMPDIR="/tmp"),
                                capture_output=True, text=True)
        if result.returncode != 0:
            sys.stderr.write(result.stdout[-4000:] + result.stderr[-4000:])
            fail(f"yosys exited with {result.returncode}")
        if not os.path.isfile(json_path):
            fail("yosys wrote no netlist")
        modules = json.load(open(json_path))["modules"]
        os.remove(json_path)
        if top not in modules:
            fail(f"top module {top} missing from the Yosys netlist")
        return {name: local_flops(name, module) for name, module in modules.items()
                if not module.get("attributes", {}).get("blackbox")}

    def separate_tables(self, kind, parameters):
        # Yosys lists the localparams of a black box as its parameters, so none
        # can be passed back. The module must declare none, and every instance
        # must show the same set.
        if kind not in self.separate:
            for source in self.sources:
                text = re.sub(r"//.*", "", open(source).read())
                body = re.search(rf"^\s*module\s+{kind}\b.*?^\s*endmodule\b", text, re.M | re.S)
                if body:
                    break
            else:
                fail(f"module {kind} not found in the sources")
            if re.search(r"\bparameter\b", body.group(0)):
                fail(f"{kind} declares a parameter, so its instances cannot share one read")
            self.separate[kind] = (parameters, self.read(kind, [], []))
        if parameters != self.separate[kind][0]:
            fail(f"instances of {kind} differ in their parameters")
        return self.separate[kind][1]

    def expand(self, tables, module_name, prefix, registers, memories, depth=0):
        if depth > 64:
            fail(f"instance tree deeper than 64 at {prefix}")
        if module_name not in tables:
            fail(f"module {module_name} missing from the Yosys netlist")
        local_registers, local_memories, instances = tables[module_name]
        registers.update({prefix + name: width for name, width in local_registers.items()})
        memories += [(prefix + memid, *shape) for memid, *shape in local_memories]
        for instance, kind, parameters in instances:
            path = f"{prefix}{instance}."
            if kind in tables:
                self.expand(tables, kind, path, registers, memories, depth + 1)
            elif kind in SEPARATE:
                self.expand(self.separate_tables(kind, parameters), kind, path, registers,
                            memories, depth + 1)
            else:
                fail(f"instance {path[:-1]} of {kind} has no netlist")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", required=True, help="file list (.f)")
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    sources, includes = [], ["rtl"]
    read_file_list(args.files, sources, includes)
    if not sources:
        fail("no source file in the file lists")
    for param in args.param:
        if not re.match(r"^\w+=\S+$", param):
            fail(f"parameter {param} is not NAME=VALUE")

    registers, memories = {}, []
    with tempfile.TemporaryDirectory(dir="/tmp") as folder:
        design = Design(sources, list(dict.fromkeys(includes)), folder)
        tables = design.read(args.top, args.param, [name for name in SEPARATE if name != args.top])
        design.expand(tables, args.top, "", registers, memories)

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
