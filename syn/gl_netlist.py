#!/usr/bin/env python3
"""Inline the PDK cell functions into a synthesized netlist"""
import argparse
import re
import sys

CELL_MODULE = re.compile(r"^module\s+(\w+)\s*\(([^)]*)\)\s*;")
DECLARATION = re.compile(r"^\s*(input|output|wire|reg)\s+([^;]*);")
GATE = re.compile(r"^\s*(\w+)\s*(\w+\s*)?\((.*)\)\s*;\s*$")
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+\s|\S+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
ESCAPED = re.compile(r"\\(\S+)\s")
MACRO = re.compile(r"^RM_IHPSG13_(1P|2P)_(\d+)x(\d+)_")


class Renamer:
    """Simple names for escaped identifiers, which Verilator mangles in its traces"""

    def __init__(self):
        self.names = {}

    def __call__(self, line):
        return ESCAPED.sub(self.replace, line)

    def replace(self, match):
        original = match.group(1)
        if original not in self.names:
            self.names[original] = f"gl_net_{len(self.names)}"
        return self.names[original] + " "

    def write(self, path):
        with open(path, "w") as handle:
            for original, name in self.names.items():
                handle.write(f"{name} {original}\n")


class RenamedOutput:
    """File writer that renames escaped identifiers on the way"""

    def __init__(self, handle, renamer):
        self.handle = handle
        self.renamer = renamer

    def write(self, text):
        self.handle.write(self.renamer(text))


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.internal = []
        self.gates = []


def read_cells(path):
    """Cell ports, internal nets and the primitives of each function section"""
    cells = {}
    cell = None
    in_function = False
    with open(path) as handle:
        for line in handle:
            code = line.split("//")[0]
            match = CELL_MODULE.match(line)
            if match:
                cell = Cell(match.group(1))
                in_function = False
                continue
            if cell is None:
                continue
            if "// Function" in line:
                in_function = True
                continue
            if "// Timing" in line or code.strip().startswith(("specify", "endmodule")):
                if in_function and cell.gates:
                    cells[cell.name] = cell
                in_function = False
                if code.strip().startswith("endmodule"):
                    cell = None
                continue
            match = DECLARATION.match(code)
            if match:
                names = [name.strip() for name in match.group(2).split(",")]
                if match.group(1) == "input":
                    cell.inputs += names
                elif match.group(1) == "output":
                    cell.outputs += names
                elif match.group(1) == "wire" and in_function:
                    cell.internal += names
                continue
            if in_function and code.strip():
                match = GATE.match(code)
                if not match:
                    raise SystemExit(f"gl_netlist: cannot read {cell.name}: {line.strip()}")
                arguments = [argument.strip() for argument in match.group(3).split(",")]
                cell.gates.append((match.group(1), arguments))
    return cells


def inline(cell, instance, pins, output, hidden):
    """Write one cell instance as its primitives"""
    base = instance.strip().lstrip("\\")
    nets = {}
    # Keep the nets inside a cell out of a Verilator trace
    if hidden and (cell.internal or set(cell.outputs) - set(pins)):
        output.write("  /*verilator tracing_off*/\n")
    for name in cell.internal:
        nets[name] = f"\\{base}.{name} "
        output.write(f"  wire {nets[name]};\n")
    for name in cell.inputs:
        net = pins.get(name, "").strip()
        nets[name] = net + " " if net else "1'bz"
        nets[f"delayed_{name}"] = nets[name]
    for name in cell.outputs:
        net = pins.get(name, "").strip()
        if not net:
            net = f"\\{base}.{name}"
            output.write(f"  wire {net} ;\n")
        nets[name] = net + " "
    if hidden and (cell.internal or set(cell.outputs) - set(pins)):
        output.write("  /*verilator tracing_on*/\n")
    # Without timing checks the notifier never changes from X
    nets["notifier"] = "1'bx"
    for index, (gate, arguments) in enumerate(cell.gates):
        connected = ", ".join(nets.get(argument, argument) for argument in arguments)
        # Name the primitives for Verilator, which runs them as modules
        name = f" \\{base}.gate{index} " if hidden else " "
        output.write(f"  {gate}{name}({connected});\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cells", required=True, help="PDK standard-cell Verilog")
    parser.add_argument("--remove-buffers", action="store_true")
    parser.add_argument("--rename", help="give escaped names simple ones and list them here")
    parser.add_argument("--generic-macros", action="store_true",
                        help="instantiate the SRAM macros as the generic models of dv/tb/gl")
    parser.add_argument("netlist")
    parser.add_argument("output")
    arguments = parser.parse_args()

    cells = read_cells(arguments.cells)
    if not cells:
        raise SystemExit(f"gl_netlist: no cell functions in {arguments.cells}")
    inlined = 0
    removed = 0
    kept = {}
    renamer = Renamer() if arguments.rename else None
    with open(arguments.netlist) as source, open(arguments.output, "w") as target:
        output = target
        if renamer:
            output = RenamedOutput(target, renamer)
        lines = iter(source)
        for line in lines:
            match = INSTANCE.match(line)
            if not match or match.group(1) not in cells:
                if match:
                    kept[match.group(1)] = kept.get(match.group(1), 0) + 1
                    macro = MACRO.match(match.group(1))
                    if macro and arguments.generic_macros:
                        # Keep the instance name and give the model its shape
                        ports, depth, width = macro.groups()
                        line = line.replace(match.group(1), f"tb_gl_sram_{ports.lower()} #(.DEPTH({depth}), "
                                            f".WIDTH({width}))", 1)
                output.write(line)
                continue

            # Read the pins up to the closing line
            pins = {}
            for pin_line in lines:
                pin = PIN.match(pin_line)
                if pin:
                    pins[pin.group(1)] = pin.group(2)
                elif pin_line.strip() == ");":
                    break
                else:
                    raise SystemExit(f"gl_netlist: unexpected line in {match.group(2)}: {pin_line.strip()}")
            cell = cells[match.group(1)]
            unknown = set(pins) - set(cell.inputs) - set(cell.outputs)
            if unknown:
                raise SystemExit(f"gl_netlist: {match.group(2)} has pins {sorted(unknown)} unknown to {cell.name}")
            if arguments.remove_buffers and re.match(r"sg13g2_buf_\d+$", cell.name):
                output.write(f"  assign {pins['X']} = {pins['A']};\n")
                removed += 1
            else:
                inline(cell, match.group(2), pins, output, renamer is not None)
                inlined += 1
    if renamer:
        renamer.write(arguments.rename)
    print(f"gl netlist: {inlined} cells inlined, {removed} buffers removed, "
          f"{sum(kept.values())} instances kept ({', '.join(sorted(kept)) or 'none'})", flush=True)


if __name__ == "__main__":
    main()
