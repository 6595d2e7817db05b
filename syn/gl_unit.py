#!/usr/bin/env python3
"""Unit port recorder and netlist replay bench for the power flow"""
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TOP = os.path.join(ROOT, "rtl", "snp_top.v")
CLOCK = re.compile(r"^(clk|top_clk_\w+)$")
PERIOD_PS = 13020
HALF_PERIOD = "6.510"


def instances():
    """Port names of every unit instance of snp_top, in order, with their
    connections"""
    units = {}
    current = None
    for number, line in enumerate(open(TOP), 1):
        match = re.match(r"^\s*(snp_\w+)\s+u_(\w+)\s*\($", line)
        if match and match.group(1) == f"snp_{match.group(2)}":
            current = units.setdefault(match.group(2), [])
            continue
        if current is None:
            continue
        if line.strip() == ");":
            current = None
            continue
        match = re.match(r"^\s*\.(\w+)\s*\((.*)\),?\s*$", line)
        if not match:
            raise SystemExit(f"gl unit: cannot read line {number} of {TOP}: {line.strip()}")
        current.append((match.group(1), match.group(2).strip()))
    if not units:
        raise SystemExit(f"gl unit: no unit instances in {TOP}")
    return units


def recorder(arguments):
    """Write the recorder, bound into tb_top, that writes the ports of one
    unit at every falling clock edge"""
    units = instances()
    lines = ["// Unit port recorder, written by syn/gl_unit.py from rtl/snp_top.v", "",
             "module tb_gl_unit_record;", "",
             "  string  unit = \"\";", "  string  path;", "  integer handle = 0;",
             "  longint cycle = 0;", "  bit     have_previous = 1'b0;",
             "  string  previous = \"\";", "  string  written = \"\";", "  string  ports;",
             "  string  flags;", "  string  line;", ""]

    # Note the rising edges of every unit clock port
    for unit, ports in units.items():
        for port, connection in ports:
            if CLOCK.match(connection):
                lines.append(f"  bit {unit}_{port}_edge = 1'b0;")
                lines.append(f"  always @(posedge tb_top.u_dut.u_{unit}.{port}) "
                             f"{unit}_{port}_edge = 1'b1;")
    lines.append("")

    # Open the record and name its columns
    lines += ["  initial begin",
              "    if ($value$plusargs(\"gl_unit=%s\", unit) && "
              "$value$plusargs(\"gl_unit_record=%s\", path)) begin",
              "      handle = $fopen(path, \"w\");",
              "      if (handle == 0) $fatal(1, \"gl unit: cannot open %s\", path);",
              "      case (unit)"]
    for unit, ports in units.items():
        clocks = [port for port, connection in ports if CLOCK.match(connection)]
        data = [port for port, connection in ports if not CLOCK.match(connection)]
        lines.append(f"        \"{unit}\": $fwrite(handle, \"# clocks {' '.join(clocks)} "
                     f"ports {' '.join(data)}\\n\");")
    lines += ["        default: $fatal(1, \"gl unit: no unit %s in snp_top\", unit);",
              "      endcase", "    end", "  end", ""]

    # Write a line when a value changes. The clock edge that follows the
    # values of a falling edge is known only at the next falling edge, so
    # each line is written one cycle late.
    lines += ["  always @(negedge tb_top.clk) begin", "    if (handle != 0) begin",
              "      case (unit)"]
    for unit, ports in units.items():
        clocks = [port for port, connection in ports if CLOCK.match(connection)]
        data = [port for port, connection in ports if not CLOCK.match(connection)]
        values = ", ".join(f"tb_top.u_dut.u_{unit}.{port}" for port in data)
        lines.append(f"        \"{unit}\": begin")
        lines.append(f"          ports = $sformatf(\"{' '.join(['%h'] * len(data))}\", {values});")
        lines.append("          flags = {" + ", ".join(
            f"{unit}_{port}_edge ? \"1\" : \"0\"" for port in clocks) + "};")
        for port in clocks:
            lines.append(f"          {unit}_{port}_edge = 1'b0;")
        lines.append("        end")
    lines += ["        default: ;", "      endcase",
              "      if (have_previous) begin",
              "        line = {flags, \" \", previous};",
              "        if (line != written) $fwrite(handle, \"%0d %s\\n\", cycle - 1, line);",
              "        written = line;", "      end",
              "      previous = ports;", "      have_previous = 1'b1;", "      cycle++;",
              "    end", "  end", "",
              "  final begin", "    if (handle != 0) begin",
              "      $fwrite(handle, \"# end %0d\\n\", cycle - 1);", "      $fclose(handle);",
              "    end", "  end", "", "endmodule", "",
              "bind tb_top tb_gl_unit_record u_gl_unit_record ();", ""]
    write_if_changed(arguments.out, "\n".join(lines))
    return 0


def write_if_changed(path, text):
    """Write a generated file, leaving its time stamp alone when unchanged"""
    if os.path.isfile(path) and open(path).read() == text:
        return
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as handle:
        handle.write(text)


def netlist_ports(path, design):
    """Direction and width of every port of the netlist's top module"""
    ports = {}
    inside = False
    for line in open(path):
        if re.match(rf"^module\s+{re.escape(design)}\s*\(", line):
            inside = True
            continue
        if not inside:
            continue
        if line.startswith("endmodule"):
            break
        match = re.match(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
        if match:
            direction, high, low, name = match.groups()
            width = abs(int(high) - int(low)) + 1 if high is not None else 1
            ports[name] = (direction, width)
    if not ports:
        raise SystemExit(f"gl unit: no module {design} with ports in {path}")
    return ports


def bench(arguments):
    """Write the replay bench of a unit netlist from the record's columns"""
    design = arguments.design
    ports = netlist_ports(arguments.netlist, design)
    with open(arguments.record) as handle:
        header = handle.readline().split()
    if header[:2] != ["#", "clocks"] or "ports" not in header:
        raise SystemExit(f"gl unit: {arguments.record} has no column header")
    split = header.index("ports")
    clocks, data = header[2:split], header[split + 1:]
    missing = sorted(set(ports) - set(clocks) - set(data))
    extra = sorted(set(clocks + data) - set(ports))
    if missing or extra:
        raise SystemExit(f"gl unit: the netlist ports and the record differ: missing "
                         f"{missing}, extra {extra}")
    if any(ports[port] != ("input", 1) for port in clocks):
        raise SystemExit("gl unit: a clock port of the record is not a one-bit input")
    inputs = [port for port in data if ports[port][0] == "input"]
    outputs = [port for port in data if ports[port][0] == "output"]
    if len(inputs) + len(outputs) != len(data):
        raise SystemExit("gl unit: the netlist has an inout port")

    def declaration(kind, name, width):
        return f"  {kind} [{width - 1}:0] {name};" if width > 1 else f"  {kind} {name};"

    lines = [f"// Replay bench of {design}, written by syn/gl_unit.py", "",
             "`timescale 1ns / 1ps", "", "module tb_gl_unit;", "",
             "  localparam integer REPORT_LIMIT = 20;", "",
             "  reg clk = 1'b0;", f"  always #{HALF_PERIOD} clk = ~clk;", "",
             "  // Recorded line, and the line now applied"]
    lines.append(f"  reg [{len(clocks) - 1}:0] next_flags;" if len(clocks) > 1 else
                 "  reg next_flags;")
    lines.append(f"  reg [{len(clocks) - 1}:0] flags = 0;" if len(clocks) > 1 else
                 "  reg flags = 1'b0;")
    for port in data:
        lines.append(declaration("reg", f"next_{port}", ports[port][1]))
    for port in inputs:
        lines.append(declaration("reg", f"in_{port}", ports[port][1]))
    for port in outputs:
        lines.append(declaration("reg", f"expected_{port}", ports[port][1]))
        lines.append(declaration("wire", f"out_{port}", ports[port][1]))
    lines.append("")
    lines.append("  // Gate each clock port with its recorded edges")
    for index, port in enumerate(clocks):
        lines.append(f"  wire clock_{port} = clk & flags[{len(clocks) - 1 - index}];" if len(clocks) > 1 else
                     f"  wire clock_{port} = clk & flags;")
    lines.append("")
    lines.append(f"  {design} u_dut (")
    connections = [f"      .{port}(clock_{port})" for port in clocks]
    connections += [f"      .{port}(in_{port})" for port in inputs]
    connections += [f"      .{port}(out_{port})" for port in outputs]
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

    # Read one line of the record
    scan_format = "%d %b" + " %h" * len(data)
    targets = ", ".join(["next_cycle", "next_flags"] + [f"next_{port}" for port in data])
    lines += ["  integer handle;", "  integer fields;", "  longint next_cycle = -1;",
              "  longint last_cycle = -1;", "  longint cycle = 0;", "  longint window_begin;",
              "  longint window_end;", "  longint checks = 0;", "  longint mismatches = 0;",
              "  longint early_mismatches = 0;", "  longint reported = 0;", "  string path;",
              "  string dump;", "  string comment;", "",
              "  task automatic read_line;", "    integer character;", "    begin",
              "      next_cycle = -1;",
              "      character = $fgetc(handle);",
              "      while (character == \"#\") begin",
              "        fields = $fgets(comment, handle);",
              "        if ($sscanf(comment, \" end %d\", last_cycle) != 1) "
              "$fatal(1, \"gl replay: bad comment line %s\", comment);",
              "        character = $fgetc(handle);", "      end",
              "      if (character != -1) begin",
              "        fields = $ungetc(character, handle);",
              f"        fields = $fscanf(handle, \"{scan_format}\\n\", {targets});",
              f"        if (fields != {len(data) + 2}) "
              "$fatal(1, \"gl replay: cannot read the record after cycle %0d\", cycle);",
              "      end", "    end", "  endtask", ""]

    # Open the record and the window
    lines += ["  initial begin",
              "    if (!$value$plusargs(\"record=%s\", path)) $fatal(1, \"gl replay: no +record\");",
              "    if (!$value$plusargs(\"window_begin=%d\", window_begin) ||",
              "        !$value$plusargs(\"window_end=%d\", window_end))",
              "      $fatal(1, \"gl replay: no +window_begin or +window_end\");",
              "    handle = $fopen(path, \"r\");",
              "    if (handle == 0) $fatal(1, \"gl replay: cannot open %s\", path);",
              "    fields = $fgets(comment, handle);",
              "    read_line();",
              "    if (next_cycle != 0) $fatal(1, \"gl replay: the record does not start at cycle 0\");",
              "    $display(\"gl replay: %s, window %0d to %0d ps\", path, window_begin, window_end);",
              "    #(window_begin * 1ps);",
              "    if ($value$plusargs(\"dump=%s\", dump)) begin",
              "      $dumpfile(dump);",
              "      $dumpvars(0, u_dut);",
              "    end",
              "    $display(\"gl replay: window opens at cycle %0d\", cycle);",
              "    #((window_end - window_begin) * 1ps);",
              "    $display(\"gl replay: window closes at cycle %0d\", cycle);",
              "    if (last_cycle >= 0 && last_cycle < cycle - 1)",
              "      $display(\"FAIL: the record ends at cycle %0d, before the window\", last_cycle);",
              "    if (mismatches == 0 && checks > 0)",
              "      $display(\"gl replay: PASS, %0d checks in the window, %0d mismatches before it\","
              " checks, early_mismatches);",
              "    else",
              "      $display(\"gl replay: FAIL, %0d of %0d checks in the window failed, %0d "
              "mismatches before it\", mismatches, checks, early_mismatches);",
              "    $finish;", "  end", ""]

    # Apply a line at its falling edge, with the clock edges that follow it
    apply = [f"      in_{port} = next_{port};" for port in inputs]
    apply += [f"      expected_{port} = next_{port};" for port in outputs]
    lines += ["  always @(negedge clk) begin", "    if (next_cycle == cycle) begin",
              "      flags = next_flags;"] + apply + ["      read_line();", "    end",
              "    if (cycle % 100000 == 0) $display(\"gl replay: cycle %0d\", cycle);",
              "    cycle++;", "  end", ""]

    # Compare every output half a nanosecond before the rising edge
    lines += ["  always begin", "    @(negedge clk);", "    #6.0;"]
    for port in outputs:
        lines += [f"    if ($realtime * 1000 >= window_begin) checks++;",
                  f"    if (out_{port} !== expected_{port}) begin",
                  f"      if ($realtime * 1000 < window_begin) begin",
                  "        if (early_mismatches < REPORT_LIMIT) $display(\"note cycle %0d: "
                  f"{port} is %h, recorded %h\", cycle - 1, out_{port}, expected_{port});",
                  "        early_mismatches++;",
                  "      end else begin",
                  "        mismatches++;",
                  "        if (reported < REPORT_LIMIT) $display(\"FAIL cycle %0d: "
                  f"{port} is %h, recorded %h\", cycle - 1, out_{port}, expected_{port});",
                  "        reported++;", "      end", "    end"]
    lines += ["  end", "", "endmodule", ""]
    write_if_changed(arguments.out, "\n".join(lines))
    print(f"gl unit: {design} bench with {len(clocks)} clock ports, {len(inputs)} inputs and "
          f"{len(outputs)} outputs", flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    step = commands.add_parser("recorder")
    step.add_argument("--out", required=True)
    step = commands.add_parser("bench")
    step.add_argument("--design", required=True)
    step.add_argument("--netlist", required=True)
    step.add_argument("--record", required=True)
    step.add_argument("--out", required=True)
    arguments = parser.parse_args()
    return {"recorder": recorder, "bench": bench}[arguments.command](arguments)


if __name__ == "__main__":
    sys.exit(main())
