#!/usr/bin/env python3
"""Power flow steps: traced build, activity mapping and summary"""
import argparse
import collections
import math
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import run_tests  # noqa: E402


# Build the top-level testbench with SAIF tracing
def build(arguments):
    bench = run_tests.Test("top", ["power", "tb_top", "dv/tb/top/tb_top.f", "-", "0", "must-pass"],
                           "power")
    os.makedirs(arguments.build_dir, exist_ok=True)
    command = ["verilator"] + run_tests.VERILATOR_FLAGS
    # Raise the trace limits, which leave out long delay lines and wide buses by default
    command += ["--trace-saif", "--trace-underscore", "--trace-max-array", "4096",
                "--trace-max-width", "4096", "-j", str(arguments.jobs),
                "--top-module", "tb_top", "-Mdir", arguments.build_dir, "-o", "sim"]
    command += run_tests.build_arguments(bench)
    command += sorted(run_tests.glob.glob(os.path.join(ROOT, "rtl", "lint", "*.vlt")))
    # Skip the build when the command is unchanged and the binary is newer than every source
    binary = os.path.join(arguments.build_dir, "sim")
    log = os.path.join(arguments.build_dir, "build.log")
    sources = [token for token in command if os.path.isfile(token)]
    sources += [os.path.join(ROOT, "dv", "tb", "top", name) for name in ("tb_top.f", "build.args")]
    previous = ""
    if os.path.isfile(log):
        with open(log) as handle:
            previous = handle.readline().rstrip("\n")
    if os.path.isfile(binary) and previous == " ".join(command) and \
            all(os.path.getmtime(source) < os.path.getmtime(binary) for source in sources):
        print("power: the traced testbench is up to date", flush=True)
        return 0
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_BASEDIR"] = ROOT
        environment.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    print(f"power: building the traced testbench in {os.path.relpath(arguments.build_dir, ROOT)}",
          flush=True)
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        code = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT,
                               stdin=subprocess.DEVNULL, env=environment)
    if code != 0:
        print(run_tests.tail(log))
        print("power: traced build failed")
        return 1
    print(f"power: traced build done ({time.time() - start:.0f} s)", flush=True)
    return 0


def window_of(log_path):
    """Window edges in ps and the checks the run reported."""
    opened = closed = None
    with open(log_path, errors="replace") as handle:
        for line in handle:
            if "power: window opens" in line:
                opened = line.strip()
            elif "power: window closes" in line:
                closed = line.strip()
    if opened is None or closed is None:
        raise SystemExit(f"power: no window in {log_path}")
    match = re.search(r"after (\d+) cycles, ([\d.]+) ns to ([\d.]+) ns, sample (\d+), "
                      r"(\d+) beats accepted, (\d+) errors", closed)
    if not match:
        raise SystemExit(f"power: cannot parse '{closed}'")
    start = re.search(r"at sample (\d+), [\d.]+ ns, (\d+) beats accepted", opened)
    if not start:
        raise SystemExit(f"power: cannot parse '{opened}'")
    cycles, begin, end, end_sample, beats, errors = match.groups()
    window = {"cycles": int(cycles), "begin_ps": round(float(begin) * 1000),
              "end_ps": round(float(end) * 1000), "start_sample": int(start.group(1)),
              "end_sample": int(end_sample), "beats": int(beats) - int(start.group(2)),
              "errors": int(errors), "run_end_ps": None, "reads": {}}

    # Registers read around the window, and the end of the run after the reads
    with open(log_path, errors="replace") as handle:
        for line in handle:
            found = re.search(r"power: read (\w+) = (\d+) (before|after) the window", line)
            if found:
                window["reads"].setdefault(found.group(1), {})[found.group(3)] = int(found.group(2))
            found = re.search(r"power: run ends at ([\d.]+) ns", line)
            if found:
                window["run_end_ps"] = round(float(found.group(1)) * 1000)
    return window


# SAIF reading
SAIF_TOKEN = re.compile(r"\(|\)|(?:\\.|[^\s()\\])+")


def saif_tokens(path):
    """Tokens with escapes removed from names."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.lstrip().startswith("//"):
                continue
            for token in SAIF_TOKEN.findall(line):
                yield token if token in "()" else re.sub(r"\\(.)", r"\1", token)


def read_saif(path):
    """Header values and (scope tuple, name, T1, TC) of every signal bit."""
    header = {}
    records = []
    scope = []
    frames = []
    tokens = list(saif_tokens(path))
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == ")":
            if frames and frames.pop() == "INSTANCE":
                scope.pop()
            index += 1
            continue
        if token != "(":
            index += 1
            continue
        keyword = tokens[index + 1]
        if keyword in ("DURATION", "TIMESCALE", "DIVIDER", "SAIFVERSION", "DIRECTION",
                       "PROGRAM_NAME", "DESIGN", "DATE", "VENDOR", "PROGRAM_VERSION"):
            header[keyword] = tokens[index + 2] if tokens[index + 2] != ")" else ""
            while tokens[index] != ")":
                index += 1
            index += 1
            continue
        if keyword == "INSTANCE":
            scope.append(tokens[index + 2])
            frames.append("INSTANCE")
            index += 3
            continue
        if keyword in ("SAIFILE", "NET", "PORT"):
            frames.append(keyword)
            index += 2
            continue

        # A signal bit: (name (T0 n) (T1 n) ... (TC n))
        values = {}
        index += 2
        while tokens[index] == "(":
            values[tokens[index + 1]] = int(tokens[index + 2])
            index += 4
        index += 1
        records.append((tuple(scope), keyword, values.get("T1", 0), values.get("TC", 0)))
    return header, records


def canonical(parts):
    """Netlist-style name of an RTL signal bit: scopes and name joined by dots."""
    text = ".".join(parts)
    return text.replace("(", "[").replace(")", "]")


# Netlist reading
DECLARATION = re.compile(r"^\s*(wire|input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
CELL_START = re.compile(r"^\s*(\S+)\s+(\S+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\)\s*,?\s*$")
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;")
REFERENCE = re.compile(r"(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?$")


def verilog_name(token):
    token = token.strip()
    return token[1:] if token.startswith("\\") else token


def split_concatenation(text):
    inner = text.strip()[1:-1]
    return [part.strip() for part in inner.split(",")]


def expand(reference, widths):
    """Bit keys of a net reference, most significant first; None for constants."""
    reference = reference.strip()
    if reference.startswith("{"):
        bits = []
        for part in split_concatenation(reference):
            bits += expand(part, widths)
        return bits
    match = re.match(r"(\d+)'[hbd]", reference)
    if match:
        return [None] * int(match.group(1))
    match = REFERENCE.match(reference)
    if not match:
        return [None]
    name = verilog_name(match.group(1))
    if match.group(2) is not None:
        high = int(match.group(2))
        low = int(match.group(3)) if match.group(3) is not None else high
        step = -1 if high >= low else 1
        return [f"{name}[{bit}]" for bit in range(high, low + step, step)]
    if name in widths:
        high, low = widths[name]
        step = -1 if high >= low else 1
        return [f"{name}[{bit}]" for bit in range(high, low + step, step)]
    return [name]


def read_liberty_outputs(paths):
    """Output pin and bus names of every cell in the Liberty files."""
    outputs = {}
    for path in paths:
        cell = None
        pin = None
        with open(path, errors="replace") as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                match = re.match(r"\s*(?:pin|bus)\s*\(\s*\"?([\w$]+)", line)
                if match:
                    pin = match.group(1)
                    continue
                if cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                    outputs[cell].add(pin)
    return outputs


def read_netlist(path, outputs):
    """Driver pin of each net bit ({bit key: (instance, pin)}) and the assigns."""
    widths = {}
    connections = []
    aliases = []
    macros = []
    cell = instance = None
    with open(path, errors="replace") as handle:
        for line in handle:
            if instance is None:
                match = DECLARATION.match(line)
                if match:
                    if match.group(2) is not None:
                        widths[verilog_name(match.group(4))] = (int(match.group(2)),
                                                                int(match.group(3)))
                    continue
                match = ASSIGN.match(line)
                if match:
                    aliases.append((match.group(1), match.group(2)))
                    continue
                match = CELL_START.match(line)
                if match and match.group(1) not in ("module", "assign"):
                    cell, instance = match.group(1), verilog_name(match.group(2))
                    if cell.startswith("RM_"):
                        macros.append(instance)
                continue
            if line.strip().startswith(");"):
                cell = instance = None
                continue
            match = PIN.match(line)
            if match and match.group(1) in outputs.get(cell, ()):
                connections.append((instance, match.group(1), match.group(2)))

    drivers = {}
    for instance, pin, reference in connections:
        bits = expand(reference, widths)
        for position, bit in enumerate(bits):
            if bit is None:
                continue
            name = pin if len(bits) == 1 else f"{pin}[{len(bits) - 1 - position}]"
            drivers[bit] = (instance, name)
    alias_bits = []
    for target, source in aliases:
        targets = expand(target, widths)
        sources = expand(source, widths)
        if len(targets) == len(sources):
            alias_bits += [(a, b) for a, b in zip(targets, sources) if a and b]
    return drivers, alias_bits, macros


def add_flat_arrays(bits):
    """Add the flat names that synthesis gives to the bits of unpacked arrays.

    An array x[L:H] of W-bit words becomes one vector in the netlist, with the
    left element in the most significant word, so x[e][b] is x[(H - e) * W + b],
    or x[0][(H - e) * W + b] where synthesis made it a one-word memory. Every
    array of the RTL is declared ascending.
    """
    arrays = {}
    for key in bits:
        match = re.match(r"^(.*)\[(\d+)\]\[(\d+)\]$", key)
        if match:
            entry = arrays.setdefault(match.group(1), [0, 0, []])
            entry[0] = max(entry[0], int(match.group(2)))
            entry[1] = max(entry[1], int(match.group(3)) + 1)
            entry[2].append((int(match.group(2)), int(match.group(3)), key))
    for base, (high, width, members) in arrays.items():
        for element, bit, key in members:
            flat = (high - element) * width + bit
            bits.setdefault(f"{base}[{flat}]", bits[key])
            # Arrays that pass through memory inference come out as word 0
            bits.setdefault(f"{base}[0][{flat}]", bits[key])


def activity(arguments):
    window = window_of(arguments.log)
    duration = window["end_ps"] - window["begin_ps"]
    header, records = read_saif(arguments.saif)
    if "DURATION" not in header or not records:
        raise SystemExit(f"power: {arguments.saif} has no duration or no signals")
    scale = header.get("TIMESCALE", "1ps")
    if scale != "1ps":
        raise SystemExit(f"power: SAIF timescale {scale}, expected 1ps")
    # This Verilator counts DURATION from time zero, a later one may count from the dump start
    # The reads after the window, if any, lengthen the dump by a few cycles
    ends = [window["end_ps"], duration]
    if window["run_end_ps"] is not None:
        ends += [window["run_end_ps"], window["run_end_ps"] - window["begin_ps"]]
    if min(abs(int(header["DURATION"]) - end) for end in ends) > 1000:
        raise SystemExit(f"power: SAIF duration {header['DURATION']} matches neither the window "
                         f"end nor its length")
    print(f"power: {len(records)} signal bits in {arguments.saif}, window {duration} ps "
          f"({window['cycles']} cycles), SAIF duration {header['DURATION']}", flush=True)

    # Signal bits by netlist-style name
    bits = {}
    top_nets = []
    prefix = tuple(arguments.scope.split("/"))
    for scope, name, t1, tc in records:
        if scope[:len(prefix)] != prefix:
            continue
        key = canonical(list(scope[len(prefix):]) + [name])
        bits[key] = (t1, tc)
        if scope == prefix:
            top_nets.append((name, t1, tc))

    # Write the design's own nets again with the window as the duration. The
    # dump has the test package as a second top instance, which read_saif
    # refuses, and its T0 counts the time before the window.
    with open(arguments.ports_saif, "w") as handle:
        handle.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DIVIDER / )\n'
                     f"(TIMESCALE 1ps)\n(DURATION {duration})\n")
        for depth, name in enumerate(prefix):
            handle.write(" " * (depth + 1) + f"(INSTANCE {name}\n")
        handle.write(" " * (len(prefix) + 1) + "(NET\n")
        for name, t1, tc in top_nets:
            t1 = min(t1, duration)
            escaped = re.sub(r"([\[\]()\\/])", r"\\\1", name)
            handle.write(" " * (len(prefix) + 2) + f"({escaped} (T0 {duration - t1}) (T1 {t1}) "
                         f"(TX 0) (TC {tc}))\n")
        handle.write(" " * (len(prefix) + 1) + ")\n")
        for depth in reversed(range(len(prefix))):
            handle.write(" " * (depth + 1) + ")\n")
        handle.write(")\n")

    add_flat_arrays(bits)

    outputs = read_liberty_outputs(arguments.liberty)
    drivers, aliases, macros = read_netlist(arguments.netlist, outputs)
    with open(os.path.join(os.path.dirname(arguments.stats), "macros.txt"), "w") as handle:
        handle.write("".join(f"{name}\n" for name in macros))
    print(f"power: {len(drivers)} driven nets in the netlist", flush=True)

    # Follow assigns so that an alias reaches its driver
    for target, source in aliases:
        if source in drivers and target not in drivers:
            drivers[target] = drivers[source]
        elif target in drivers and source not in drivers:
            drivers[source] = drivers[target]

    mapped = {}
    registers = set()
    register_hits = set()
    for net, (instance, pin) in drivers.items():
        is_register = "$_" in instance and pin in ("Q", "Q_N")
        if is_register:
            registers.add(instance)
        # A register is found by its own name when its output net took another name
        invert = False
        source = bits.get(net)
        if source is None and is_register:
            source = bits.get(instance.split("$_")[0])
            invert = pin == "Q_N"
        if source is None:
            continue
        t1, tc = source
        if invert:
            t1 = duration - t1
        # TC counts toggles inside the window only. T1 is the high time inside the window,
        # while the dump's own DURATION and T0 also count the time before it.
        duty = min(max(t1 / duration, 0.0), 1.0)
        density = tc / (duration / 1000.0)
        key = f"{instance}/{pin}"
        if key in mapped:
            continue
        mapped[key] = (density, duty)
        if is_register:
            register_hits.add(instance)
    registers = len(registers)
    register_hits = len(register_hits)

    with open(arguments.out, "w") as handle:
        handle.write("# Activity from the simulation window, mapped to netlist driver pins\n")
        handle.write(f"# window {window['begin_ps']} ps to {window['end_ps']} ps, "
                     f"{window['cycles']} cycles, samples {window['start_sample']} to "
                     f"{window['end_sample']}\n")
        handle.write("set power_activity_pins {\n")
        for key in sorted(mapped):
            density, duty = mapped[key]
            handle.write(f"  {{{key}}} {density:.6g} {duty:.6g}\n")
        handle.write("}\n")
    with open(arguments.stats, "w") as handle:
        handle.write(f"window_ps {window['begin_ps']} {window['end_ps']}\n")
        handle.write(f"window_cycles {window['cycles']}\n")
        handle.write(f"window_samples {window['start_sample']} {window['end_sample']}\n")
        handle.write(f"window_beats {window['beats']}\n")
        handle.write(f"window_errors {window['errors']}\n")
        for address, values in sorted(window["reads"].items()):
            handle.write(f"read_{address} {values.get('before', -1)} {values.get('after', -1)}\n")
        handle.write(f"saif_bits {len(bits)}\n")
        handle.write(f"netlist_driven_nets {len(drivers)}\n")
        handle.write(f"mapped_pins {len(mapped)}\n")
        handle.write(f"register_outputs {registers}\n")
        handle.write(f"register_outputs_mapped {register_hits}\n")
    print(f"power: {len(mapped)} driver pins mapped, {register_hits} of {registers} register "
          f"outputs", flush=True)
    if not mapped or register_hits == 0:
        print("power: no register output matched the simulation names")
        return 1
    return 0


# Liberty facts for the breakdown: area, pin capacitance, and the internal
# power, input capacitance and leakage of one buffer
def read_liberty_cells(paths, buffer_name):
    areas = {}
    capacitance = {}
    clock_pins = set()
    buffer = {"tables": [], "capacitance": None, "leakage": None}
    for path in paths:
        cell = pin = None
        table = None
        with open(path, errors="replace") as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell, pin = match.group(1), None
                    continue
                if cell is None:
                    continue
                match = re.match(r"\s*area\s*:\s*([\d.eE+-]+)", line)
                if match and pin is None:
                    areas[cell] = float(match.group(1))
                    continue
                match = re.match(r"\s*(?:pin|bus)\s*\(\s*\"?([\w$]+)", line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r"\s*capacitance\s*:\s*([\d.eE+-]+)", line)
                if match and pin:
                    capacitance[(cell, pin)] = float(match.group(1))
                    if cell == buffer_name and pin == "A":
                        buffer["capacitance"] = float(match.group(1))
                    continue
                if pin and re.match(r"\s*clock\s*:\s*\"?true", line):
                    clock_pins.add((cell, pin))
                    continue
                if cell != buffer_name:
                    continue
                match = re.match(r"\s*cell_leakage_power\s*:\s*([\d.eE+-]+)", line)
                if match:
                    buffer["leakage"] = float(match.group(1))
                    continue
                match = re.match(r"\s*(rise_power|fall_power)\s*\(", line)
                if match:
                    table = {"index_1": None, "index_2": None, "values": [], "open": False}
                    buffer["tables"].append(table)
                    continue
                if table is not None:
                    match = re.match(r"\s*(index_1|index_2)\s*\(\s*\"([^\"]+)\"", line)
                    if match:
                        values = match.group(2).split(",")
                        table[match.group(1)] = [float(value) for value in values]
                        continue
                    if re.match(r"\s*values\s*\(", line):
                        table["open"] = True
                    if table["open"]:
                        for row in re.findall(r"\"([^\"]+)\"", line):
                            table["values"].append([float(value) for value in row.split(",")])
                        if ");" in line:
                            table = None
    return areas, capacitance, clock_pins, buffer


def interpolate(axis, value):
    """Lower index and weight of value on a table axis, clamped to its ends."""
    if value <= axis[0]:
        return 0, 0.0
    for index in range(len(axis) - 1):
        if value <= axis[index + 1]:
            return index, (value - axis[index]) / (axis[index + 1] - axis[index])
    return len(axis) - 2, 1.0


def table_value(table, slew, load):
    row, row_weight = interpolate(table["index_1"], slew)
    column, column_weight = interpolate(table["index_2"], load)
    values = table["values"]
    top = values[row][column] * (1 - column_weight) + values[row][column + 1] * column_weight
    bottom = values[row + 1][column] * (1 - column_weight) \
        + values[row + 1][column + 1] * column_weight
    return top * (1 - row_weight) + bottom * row_weight


def read_connections(path, outputs):
    """Cell, input bits and output bits of every instance in the netlist."""
    widths = {}
    instances = {}
    aliases = []
    cell = instance = None
    inputs = outs = None
    with open(path, errors="replace") as handle:
        for line in handle:
            if instance is None:
                match = DECLARATION.match(line)
                if match:
                    if match.group(2) is not None:
                        widths[verilog_name(match.group(4))] = (int(match.group(2)),
                                                                int(match.group(3)))
                    continue
                match = ASSIGN.match(line)
                if match:
                    aliases.append((match.group(1), match.group(2)))
                    continue
                match = CELL_START.match(line)
                if match and match.group(1) not in ("module", "assign"):
                    cell, instance = match.group(1), verilog_name(match.group(2))
                    inputs, outs = [], []
                continue
            if line.strip().startswith(");"):
                instances[instance] = (cell, inputs, outs)
                cell = instance = None
                continue
            match = PIN.match(line)
            if match:
                target = outs if match.group(1) in outputs.get(cell, ()) else inputs
                target.append(match.group(2))
    # Expand the references once the widths are known
    for name, (cell, inputs, outs) in instances.items():
        instances[name] = (
            cell, [bit for reference in inputs for bit in expand(reference, widths) if bit],
            [bit for reference in outs for bit in expand(reference, widths) if bit])
    alias_bits = []
    for target, source in aliases:
        targets = expand(target, widths)
        sources = expand(source, widths)
        if len(targets) == len(sources):
            alias_bits += [(a, b) for a, b in zip(targets, sources) if a and b]
    return instances, alias_bits


def top_units(top_file):
    """Instance name of every unit in the top level, mapped to its module."""
    units = {}
    with open(top_file) as handle:
        for line in handle:
            match = re.match(r"\s*(snp_\w+)\s+(u_\w+)\s*\(", line)
            if match:
                units[match.group(2)] = match.group(1)
    return units


def unit_of(instance, units):
    head = instance.split(".")[0]
    if head == instance:
        return "top level"
    if head.startswith("u_gate_"):
        return "clock gates"
    return units.get(head, head)


SEQUENTIAL = re.compile(r"^(sg13g2_df|sg13g2_sdf|sg13g2_dl|RM_)")


def signal_of(instance):
    """RTL signal of a register instance, without bit and word indices."""
    name = instance.split("$_")[0]
    return re.sub(r"(\[\d+\])+$", "", name)


def breakdown(arguments):
    """Power by unit and register group, and the clock-tree estimate."""
    failures = []
    areas, capacitance, clock_pins, buffer = read_liberty_cells(arguments.liberty,
                                                                arguments.clock_buffer)
    if not buffer["tables"] or buffer["capacitance"] is None or buffer["leakage"] is None:
        raise SystemExit(f"power: no power tables for {arguments.clock_buffer} in the libraries")
    outputs = read_liberty_outputs(arguments.liberty)
    units = top_units(arguments.top)
    print(f"power: reading the connections of {arguments.netlist}", flush=True)
    connections, aliases = read_connections(arguments.netlist, outputs)

    # Power of the cells left after buffer removal
    power = {}
    register_activity = {}
    with open(os.path.join(arguments.dir, "instances.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) not in (6, 8):
                raise SystemExit(f"power: cannot parse '{line.strip()}' in instances.txt")
            power[fields[0]] = (fields[1], float(fields[5]))
            if len(fields) == 8:
                register_activity[fields[0]] = (float(fields[6]), float(fields[7]))
    missing = [name for name in power if name not in connections]
    if missing:
        failures.append(f"{len(missing)} instances of the power report are not in the netlist, "
                        f"for example {missing[0]}")

    # Drivers of every net bit, through the assigns
    drivers = {}
    for name, (cell, inputs, outs) in connections.items():
        for bit in outs:
            drivers[bit] = name
    for target, source in aliases:
        if source in drivers and target not in drivers:
            drivers[target] = drivers[source]

    # Clock nets and the drivers of gated clocks
    clock_nets = []
    with open(os.path.join(arguments.dir, "clock_nets.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "net" and len(fields) == 6:
                clock_nets.append({"net": fields[1], "driver": fields[2], "kind": fields[3],
                                   "density": float(fields[4]), "duty": float(fields[5]),
                                   "sinks": {}})
            elif fields and fields[0] == "sink" and len(fields) == 4 and clock_nets:
                clock_nets[-1]["sinks"][(fields[1], fields[2])] = int(fields[3])
            elif fields:
                raise SystemExit(f"power: cannot parse '{line.strip()}' in clock_nets.txt")
    if not clock_nets:
        failures.append("no clock net in clock_nets.txt")
    clock_drivers = {entry["driver"].rpartition("/")[0] for entry in clock_nets
                     if entry["kind"] != "port"}

    # Charge every combinational cell to the unit of the nearest register or
    # macro that it feeds, searching backwards from all of them at once
    label = {}
    queue = collections.deque()
    for name, (cell, _, _) in connections.items():
        if SEQUENTIAL.match(cell):
            label[name] = unit_of(name, units)
            queue.append(name)
    while queue:
        name = queue.popleft()
        for bit in connections[name][1]:
            source = drivers.get(bit)
            if source is None or source in label:
                continue
            label[source] = label[name]
            queue.append(source)

    table = {}
    total = 0.0
    for name, (cell, value) in power.items():
        unit = label.get(name, "ports only")
        if SEQUENTIAL.match(cell):
            kind = "macro" if cell.startswith("RM_") else "sequential"
        elif name in clock_drivers:
            kind = "clock"
        else:
            kind = "combinational"
        entry = table.setdefault(unit, {})
        count, sum_power = entry.get(kind, (0, 0.0))
        entry[kind] = (count + 1, sum_power + value)
        total += value

    # Register groups by RTL signal
    groups = {}
    for name, (cell, value) in power.items():
        if not SEQUENTIAL.match(cell) or cell.startswith("RM_") or "$_" not in name:
            continue
        group = groups.setdefault(signal_of(name), [0, 0.0, 0.0, 0.0])
        clock, output = register_activity.get(name, (0.0, 0.0))
        group[0] += 1
        group[1] += value
        group[2] += clock
        group[3] += output

    # Clock tree: a buffer per fanout sinks at every level, each switching at
    # the rate of its clock, with wire for every sink and buffer input
    cell_area = sum(areas.get(cell, 0.0) for cell, _ in power.values())
    all_sinks = sum(sum(entry["sinks"].values()) for entry in clock_nets)
    core_area = cell_area / (arguments.utilization / 100.0)
    wire_per_pin = math.sqrt(core_area / max(all_sinks, 1))
    voltage = arguments.voltage
    fanout = arguments.fanout
    estimate = []
    for entry in clock_nets:
        sinks = sum(entry["sinks"].values())
        sink_load = sum(count * capacitance.get(key, 0.0) for key, count in entry["sinks"].items())
        levels = []
        count = sinks
        while True:
            count = -(-count // fanout)
            levels.append(count)
            if count <= 1:
                break
        buffers = sum(levels)
        leaf_load = sink_load / max(sinks, 1) * fanout + fanout * wire_per_pin * arguments.wire_cap
        energy = sum(table_value(item, arguments.slew, leaf_load) for item in buffer["tables"]) \
            / len(buffer["tables"])
        added_load = buffers * buffer["capacitance"] \
            + (sinks + buffers) * wire_per_pin * arguments.wire_cap
        # A port drives the root net, so no cell in the report carries its sink load
        if entry["kind"] == "port":
            added_load += sink_load
        rate = entry["density"]
        internal = buffers * energy * 1e-12 * rate
        switching = 0.5 * added_load * 1e-12 * voltage * voltage * rate
        leakage = buffers * buffer["leakage"] * 1e-12
        estimate.append((entry["net"], entry["driver"], sinks, buffers, rate,
                         internal, switching, leakage, unit_of(entry["net"], units)))

    with open(os.path.join(arguments.dir, "breakdown.txt"), "w") as handle:
        handle.write(f"attributed {len(power)} {total:.6e}\n")
        for unit in sorted(table):
            for kind, (count, value) in sorted(table[unit].items()):
                handle.write(f"unit {unit.replace(' ', '_')} {kind} {count} {value:.6e}\n")
        ranked = sorted(groups.items(), key=lambda item: -item[1][1])
        for signal, (bits, value, clock, output) in ranked[:arguments.top_groups]:
            unit = unit_of(signal, units).replace(" ", "_")
            handle.write(f"register_group {signal} {unit} {bits} "
                         f"{value:.6e} {clock / bits:.6e} {output / bits:.6e}\n")
        handle.write(f"clock_method {arguments.clock_buffer} {fanout} {arguments.slew} "
                     f"{wire_per_pin:.3f} {arguments.wire_cap:.6e} {core_area:.1f} {all_sinks}\n")
        for net, driver, sinks, buffers, rate, internal, switching, leakage, unit in estimate:
            handle.write(f"clock_net {net} {driver} {sinks} {buffers} {rate:.6e} {internal:.6e} "
                         f"{switching:.6e} {leakage:.6e}\n")
        for failure in failures:
            handle.write(f"failure {failure}\n")
    print(f"power: {len(power)} instances charged to {len(table)} units, "
          f"{sum(item[3] for item in estimate)} clock buffers estimated on {len(estimate)} "
          f"clock nets",
          flush=True)
    return 1 if failures else 0


def read_pairs(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                values[fields[0]] = fields[1:]
    return values


def annotation_counts(path):
    """Counts from report_activity_annotation: origin -> pins."""
    counts = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and fields[1].isdigit():
                counts[fields[0]] = int(fields[1])
            elif fields:
                raise SystemExit(f"power: cannot parse '{line.strip()}' in {path}")
    if "unannotated" not in counts:
        raise SystemExit(f"power: no unannotated count in {path}")
    return counts


def unannotated_kinds(path, macros):
    """Unannotated pins grouped by the kind of cell they belong to."""
    kinds = {}
    with open(path) as handle:
        for line in handle:
            name = line.strip()
            if not name or name.startswith(("Unannotated", "vcd ", "saif ", "input ",
                                            "unannotated ")):
                continue
            instance, _, pin = name.rpartition("/")
            if not instance:
                kind = "top-level ports"
            elif instance in macros:
                kind = "SRAM macro pins"
            elif "$_" in instance:
                kind = "register outputs" if pin in ("Q", "Q_N") else "register inputs"
            else:
                kind = "combinational cell pins"
            kinds[kind] = kinds.get(kind, 0) + 1
    return kinds


def unit_label(text):
    """Row name of a unit as written by the breakdown step, with its spaces back."""
    return text.replace("_", " ") if text in ("top_level", "clock_gates", "ports_only") else text


def read_breakdown(path, failures):
    """Units, register groups and clock-tree estimate from the breakdown step."""
    result = {"units": {}, "groups": [], "clock": [], "method": None, "attributed": None}
    if not os.path.isfile(path):
        failures.append(f"no breakdown at {path}")
        return result
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "attributed" and len(fields) == 3:
                result["attributed"] = (int(fields[1]), float(fields[2]))
            elif fields[0] == "unit" and len(fields) == 5:
                result["units"].setdefault(unit_label(fields[1]), {})[fields[2]] = \
                    (int(fields[3]), float(fields[4]))
            elif fields[0] == "register_group" and len(fields) == 7:
                result["groups"].append((fields[1], unit_label(fields[2]), int(fields[3]),
                                         float(fields[4]), float(fields[5]), float(fields[6])))
            elif fields[0] == "clock_method" and len(fields) == 8:
                result["method"] = fields[1:]
            elif fields[0] == "clock_net" and len(fields) == 9:
                result["clock"].append((fields[1], fields[2], int(fields[3]), int(fields[4]),
                                        float(fields[5]), float(fields[6]), float(fields[7]),
                                        float(fields[8])))
            elif fields[0] == "failure":
                failures.append(" ".join(fields[1:]))
            else:
                failures.append(f"unparsed breakdown line '{line.strip()}'")
    if result["attributed"] is None or not result["units"] or result["method"] is None:
        failures.append("the breakdown is incomplete")
    return result


def reference_total(path):
    """Total with the clock-tree estimate from the summary of another schedule."""
    if not os.path.isfile(path):
        return None
    with open(path) as handle:
        for line in handle:
            match = re.match(r"total with the clock-tree estimate\s+([\d.]+) mW", line)
            if match:
                return float(match.group(1))
    return None


def summary(arguments):
    folder = arguments.dir
    failures = []
    report = os.path.join(folder, "power_report.txt")
    if not os.path.isfile(report):
        print(f"power: no report at {report}")
        return 1

    # Report lines from OpenROAD
    groups = {"synth": {}, "final": {}}
    mapped_set = mapped_missing = registers = buffers = removal = None
    clock_nets = None
    capped = {}
    done = False
    with open(report) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "group" and len(fields) == 7 and fields[1] in groups:
                groups[fields[1]][fields[2]] = [float(value) for value in fields[3:]]
            elif fields[0] == "synth_mapped_pins" and len(fields) == 3:
                pass
            elif fields[0] == "slew_capped" and len(fields) == 3 and fields[1] in groups:
                capped[fields[1]] = int(fields[2])
            elif fields[0] == "mapped_pins_set" and len(fields) == 2:
                mapped_set = int(fields[1])
            elif fields[0] == "mapped_pins_missing" and len(fields) == 2:
                mapped_missing = int(fields[1])
            elif fields[0] == "synth_buffers" and len(fields) == 3:
                buffers = (int(fields[1]), float(fields[2]))
            elif fields[0] == "removed" and len(fields) == 7:
                removal = [int(value) for value in fields[1:]]
            elif fields[0] == "clock_nets" and len(fields) == 2:
                clock_nets = int(fields[1])
            elif fields[0] == "registers" and len(fields) == 2:
                registers = int(fields[1])
            elif fields == ["done"]:
                done = True
            else:
                failures.append(f"unparsed report line '{line.strip()}'")
    for stage in groups:
        for group in ("total", "sequential", "combinational", "clock", "macro"):
            if group not in groups[stage]:
                failures.append(f"no {group} group in the {stage} power report")
    if not done or mapped_set is None or registers is None or buffers is None or removal is None \
            or clock_nets is None or len(capped) != 2:
        failures.append("the power report is incomplete")

    stats = read_pairs(os.path.join(folder, "activity_stats.txt"))
    annotated = annotation_counts(os.path.join(folder, "annotation.txt"))
    direct = annotation_counts(os.path.join(folder, "annotation_saif.txt"))
    with open(os.path.join(folder, "macros.txt")) as handle:
        macros = set(handle.read().split())
    kinds = unannotated_kinds(os.path.join(folder, "unannotated.txt"), macros)
    pins = sum(annotated.values())
    annotated_pins = pins - annotated["unannotated"]
    if annotated_pins == 0 or not mapped_set:
        failures.append("no pin is annotated from simulation")
    parts = read_breakdown(os.path.join(folder, "breakdown.txt"), failures)

    milli = 1000.0
    lines = []
    lines.append(f"Power at the typical corner, schedule {arguments.schedule}")
    begin, end = (int(value) for value in stats["window_ps"])
    samples = stats["window_samples"]
    lines.append(f"case {arguments.case}")
    lines.append(f"window {stats['window_cycles'][0]} cycles, {begin / 1000:.3f} ns to "
                 f"{end / 1000:.3f} ns, samples {samples[0]} to {samples[1]}, "
                 f"{stats['window_beats'][0]} beats accepted in the window")
    lines.append(f"netlist {os.path.relpath(arguments.netlist, ROOT)}, "
                 f"RTL commit {arguments.commit}")

    # Sleep inside the window, from the DRX_SLEPT reads around it
    if arguments.schedule == "ssb":
        slept = stats.get("read_0cc")
        window_samples = int(samples[1]) - int(samples[0])
        if not slept or int(slept[0]) < 0 or int(slept[1]) < 0:
            failures.append("no DRX_SLEPT reads around the window")
        else:
            asleep = int(slept[1]) - int(slept[0])
            lines.append(f"asleep {asleep} of {window_samples} samples in the window "
                         f"({100.0 * asleep / max(window_samples, 1):.1f} %), from DRX_SLEPT")
            if asleep <= 0:
                failures.append("the block never slept in the window")
        records = stats.get("read_0a4")
        if not records or int(records[0]) < 0 or int(records[1]) < 0:
            failures.append("no MEAS_STATUS reads around the window")
        else:
            written = (int(records[1]) & 0x3F) - (int(records[0]) & 0x3F)
            lines.append(f"{written} SSB records written in the window, from MEAS_STATUS")
            if written != 1:
                failures.append(f"{written} SSB records written in the window, expected 1")

    def group_lines(stage):
        lines.append(f"{'group':<16}{'internal':>11}{'switching':>11}{'leakage':>11}"
                     f"{'total':>11}  mW")
        for group in ("sequential", "combinational", "clock", "macro", "pad", "total"):
            if group in groups[stage]:
                internal, switching, leakage, total = (value * milli
                                                       for value in groups[stage][group])
                lines.append(f"{group:<16}{internal:11.3f}{switching:11.3f}{leakage:11.3f}"
                             f"{total:11.3f}")

    lines.append(f"slew cap {arguments.slew_cap} ns, given to {capped.get('synth', 0)} driver pins "
                 f"as synthesized and {capped.get('final', 0)} after buffer removal")
    lines.append("")
    lines.append("as synthesized")
    group_lines("synth")
    if buffers:
        lines.append(f"of which {buffers[0]} synthesis buffers (sg13g2_buf_*) take "
                     f"{buffers[1] * milli:.3f} mW")
    lines.append("")
    if removal:
        removed, cells_before, cells_after, nets_before, nets_after, kept = removal
        lines.append(f"after remove_buffers: {removed} buffers removed, {kept} kept, cells "
                     f"{cells_before} to {cells_after}, nets {nets_before} to {nets_after}")
        lines.append("each removed buffer's loads moved onto the net that drove its input")
    group_lines("final")

    # Clock tree
    clock_total = sum(item[5] + item[6] + item[7] for item in parts["clock"])
    if parts["method"]:
        buffer, fanout, slew, wire, wire_cap, core_area, sinks = parts["method"]
        lines.append("")
        lines.append(f"clock-tree estimate (not measured): one {buffer} per {fanout} sinks at "
                     f"every level, {slew} ns slew, {float(wire):.1f} um of wire per pin at "
                     f"{float(wire_cap) * 1e3:.4f} fF/um, {sinks} sinks on {len(parts['clock'])} "
                     f"clock nets, core {float(core_area) / 1e6:.2f} mm2")
        lines.append(f"{'clock net':<52}{'sinks':>8}{'buffers':>8}{'MHz':>8}{'mW':>9}")
        for net, _, sinks, count, rate, internal, switching, leakage in \
                sorted(parts["clock"], key=lambda item: -(item[5] + item[6] + item[7]))[:15]:
            lines.append(f"{net[:51]:<52}{sinks:>8}{count:>8}{rate / 2e6:>8.2f}"
                         f"{(internal + switching + leakage) * milli:>9.3f}")
        lines.append(f"clock-tree estimate total          {clock_total * milli:.3f} mW, "
                     f"{sum(item[3] for item in parts['clock'])} buffers")

    lines.append("")
    lines.append("annotation")
    lines.append(f"  pins in the netlist after removal   {pins}")
    lines.append(f"  annotated from simulation           {annotated_pins} "
                 f"({100.0 * annotated_pins / max(pins, 1):.2f} %)")
    lines.append(f"    ports, by read_saif               {direct.get('saif', 0)}")
    lines.append(f"    driver pins, by name mapping      {annotated.get('input', 0)}")
    lines.append(f"  driven nets in the netlist          {stats['netlist_driven_nets'][0]}")
    lines.append(f"  nets matched to RTL signals         {stats['mapped_pins'][0]} "
                 f"({100.0 * int(stats['mapped_pins'][0]) / max(int(stats['netlist_driven_nets'][0]), 1):.2f} %)")
    lines.append(f"  register outputs matched            {stats['register_outputs_mapped'][0]} of "
                 f"{stats['register_outputs'][0]}")
    lines.append(f"  mapped pins gone with the buffers   {mapped_missing}")
    for kind, count in sorted(kinds.items()):
        lines.append(f"  unannotated {kind:<24}{count}")

    # Units, after buffer removal
    lines.append("")
    lines.append("by unit after buffer removal, combinational cells charged to the unit of the "
                 "nearest register or macro they feed")
    lines.append(f"{'unit':<14}{'registers':>10}{'reg mW':>9}{'comb cells':>11}{'comb mW':>9}"
                 f"{'clock mW':>9}{'macros':>7}{'macro mW':>9}{'total mW':>10}")
    rows = []
    for unit, kinds_of_unit in parts["units"].items():
        sequential = kinds_of_unit.get("sequential", (0, 0.0))
        combinational = kinds_of_unit.get("combinational", (0, 0.0))
        clock = kinds_of_unit.get("clock", (0, 0.0))
        macro = kinds_of_unit.get("macro", (0, 0.0))
        total = sequential[1] + combinational[1] + clock[1] + macro[1]
        rows.append((total, unit, sequential, combinational, clock, macro))
    for total, unit, sequential, combinational, clock, macro in sorted(rows, reverse=True):
        lines.append(f"{unit:<14}{sequential[0]:>10}{sequential[1] * milli:>9.3f}"
                     f"{combinational[0]:>11}{combinational[1] * milli:>9.3f}"
                     f"{clock[1] * milli:>9.3f}{macro[0]:>7}{macro[1] * milli:>9.3f}"
                     f"{total * milli:>10.3f}")
    if parts["attributed"] and "total" in groups["final"]:
        attributed = parts["attributed"][1]
        reported = groups["final"]["total"][3]
        lines.append(f"{'sum':<14}{'':>67}{attributed * milli:>10.3f}")
        if abs(attributed - reported) > 0.005 * reported:
            failures.append(f"the units add up to {attributed * milli:.3f} mW, the report to "
                            f"{reported * milli:.3f} mW")

    lines.append("")
    lines.append("largest register groups after buffer removal (clocked: share of cycles with a "
                 "clock edge, toggles: output toggles per bit per cycle)")
    lines.append(f"{'signal':<48}{'unit':<11}{'bits':>6}{'mW':>8}{'clocked':>9}{'toggles':>9}")
    cycle_rate = 76.8e6
    for signal, unit, bits, value, clock, output in parts["groups"]:
        lines.append(f"{signal[:47]:<48}{unit[:10]:<11}{bits:>6}{value * milli:>8.3f}"
                     f"{clock / (2 * cycle_rate):>9.3f}{output / cycle_rate:>9.4f}")

    # Targets
    if "total" in groups["final"]:
        measured = groups["final"]["total"][3] * milli
        total = measured + clock_total * milli
        lines.append("")
        lines.append(f"total after buffer removal          {measured:.3f} mW")
        lines.append(f"total with the clock-tree estimate  {total:.3f} mW")
        if arguments.schedule == "full":
            lines.append(f"target under 20 mW: "
                         f"{'met' if total < 20.0 else f'missed by {total - 20.0:.3f} mW'}")
        else:
            reference = reference_total(arguments.reference)
            if reference is None:
                lines.append(f"target under 10 % of the full-allocation figure: no full-allocation "
                             f"summary at {arguments.reference}")
            else:
                limit = 0.1 * reference
                lines.append(f"target under 10 % of the full-allocation figure ({limit:.3f} mW): "
                             f"{'met' if total < limit else f'missed by {total - limit:.3f} mW'}")
            lines.append(f"against 10 % of the 20 mW full-allocation target (2 mW): "
                         f"{'met' if total < 2.0 else f'missed by {total - 2.0:.3f} mW'}")
    for failure in failures:
        lines.append(f"FAIL: {failure}")
    print("\n".join(lines))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    step = commands.add_parser("build")
    step.add_argument("--build-dir", default=os.path.join(ROOT, "build", "power", "tb_top"))
    step.add_argument("--jobs", type=int, default=2)
    step = commands.add_parser("activity")
    step.add_argument("--saif", required=True)
    step.add_argument("--log", required=True)
    step.add_argument("--netlist", required=True)
    step.add_argument("--liberty", nargs="+", required=True)
    step.add_argument("--out", required=True)
    step.add_argument("--stats", required=True)
    step.add_argument("--ports-saif", required=True)
    step.add_argument("--scope", default="tb_top/u_dut", help="instance of the design in the dump")
    step = commands.add_parser("breakdown")
    step.add_argument("--dir", required=True)
    step.add_argument("--netlist", required=True)
    step.add_argument("--liberty", nargs="+", required=True)
    step.add_argument("--top", default=os.path.join(ROOT, "rtl", "snp_top.v"))
    step.add_argument("--top-groups", type=int, default=10)
    step.add_argument("--clock-buffer", default="sg13g2_buf_16")
    step.add_argument("--fanout", type=int, default=20, help="clock sinks per tree buffer")
    step.add_argument("--slew", type=float, default=0.1, help="clock slew in ns")
    step.add_argument("--wire-cap", type=float, default=1.44812e-4,
                      help="clock wire capacitance in pF per um")
    step.add_argument("--utilization", type=float, default=35.0, help="core utilization in percent")
    step.add_argument("--voltage", type=float, default=1.2)
    step = commands.add_parser("summary")
    step.add_argument("--dir", required=True)
    step.add_argument("--schedule", required=True)
    step.add_argument("--case", required=True)
    step.add_argument("--netlist", required=True)
    step.add_argument("--commit", required=True, help="RTL commit of the netlist")
    step.add_argument("--reference", help="summary of the full-allocation schedule")
    step.add_argument("--slew-cap", required=True, help="slew cap of the report in ns")
    arguments = parser.parse_args()
    if arguments.command == "build":
        return build(arguments)
    if arguments.command == "summary":
        return summary(arguments)
    if arguments.command == "breakdown":
        return breakdown(arguments)
    return activity(arguments)


if __name__ == "__main__":
    sys.exit(main())
