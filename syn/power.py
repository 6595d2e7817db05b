#!/usr/bin/env python3
"""Power flow steps: traced build, activity mapping and summary"""
import argparse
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
    return {"cycles": int(cycles), "begin_ps": round(float(begin) * 1000),
            "end_ps": round(float(end) * 1000), "start_sample": int(start.group(1)),
            "end_sample": int(end_sample), "beats": int(beats) - int(start.group(2)),
            "errors": int(errors)}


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
    if abs(int(header["DURATION"]) - window["end_ps"]) > 1000 and \
            abs(int(header["DURATION"]) - duration) > 1000:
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


def summary(arguments):
    folder = arguments.dir
    failures = []
    report = os.path.join(folder, "power_report.txt")
    if not os.path.isfile(report):
        print(f"power: no report at {report}")
        return 1

    # Report lines from OpenSTA
    groups = {}
    units = []
    mapped_set = mapped_missing = registers = buffers = None
    done = False
    with open(report) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "group" and len(fields) == 6:
                groups[fields[1]] = [float(value) for value in fields[2:]]
            elif fields[0] == "unit" and len(fields) == 5:
                units.append((fields[1], fields[2], int(fields[3]), float(fields[4])))
            elif fields[0] == "mapped_pins_set" and len(fields) == 2:
                mapped_set = int(fields[1])
            elif fields[0] == "mapped_pins_missing" and len(fields) == 2:
                mapped_missing = int(fields[1])
            elif fields[0] == "buffers" and len(fields) == 3:
                buffers = (int(fields[1]), float(fields[2]))
            elif fields[0] == "registers" and len(fields) == 2:
                registers = int(fields[1])
            elif fields == ["done"]:
                done = True
            else:
                failures.append(f"unparsed report line '{line.strip()}'")
    for group in ("total", "sequential", "combinational", "clock", "macro"):
        if group not in groups:
            failures.append(f"no {group} group in the power report")
    if not done or mapped_set is None or registers is None or buffers is None:
        failures.append("the power report is incomplete")
    if not units:
        failures.append("no unit lines in the power report")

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

    milli = 1000.0
    lines = []
    lines.append(f"Power at the typical corner, schedule {arguments.schedule}")
    begin, end = (int(value) for value in stats["window_ps"])
    samples = stats["window_samples"]
    lines.append(f"case {arguments.case}")
    lines.append(f"window {stats['window_cycles'][0]} cycles, {begin / 1000:.3f} ns to "
                 f"{end / 1000:.3f} ns, samples {samples[0]} to {samples[1]}, "
                 f"{stats['window_beats'][0]} beats accepted in the window")
    lines.append(f"netlist {os.path.relpath(arguments.netlist, ROOT)}")
    lines.append("")
    lines.append(f"{'group':<16}{'internal':>11}{'switching':>11}{'leakage':>11}{'total':>11}  mW")
    for group in ("sequential", "combinational", "clock", "macro", "pad", "total"):
        if group in groups:
            internal, switching, leakage, total = (value * milli for value in groups[group])
            lines.append(f"{group:<16}{internal:11.3f}{switching:11.3f}{leakage:11.3f}"
                         f"{total:11.3f}")
    if buffers:
        lines.append(f"of which {buffers[0]} synthesis buffers (sg13g2_buf_*) take "
                     f"{buffers[1] * milli:.3f} mW")
    lines.append("")
    lines.append("annotation")
    lines.append(f"  pins in the netlist                 {pins}")
    lines.append(f"  annotated from simulation           {annotated_pins} "
                 f"({100.0 * annotated_pins / max(pins, 1):.2f} %)")
    lines.append(f"    ports, by read_saif               {direct.get('saif', 0)}")
    lines.append(f"    driver pins, by name mapping      {annotated.get('input', 0)}")
    lines.append(f"  driven nets in the netlist          {stats['netlist_driven_nets'][0]}")
    lines.append(f"  nets matched to RTL signals         {stats['mapped_pins'][0]} "
                 f"({100.0 * int(stats['mapped_pins'][0]) / max(int(stats['netlist_driven_nets'][0]), 1):.2f} %)")
    lines.append(f"  register outputs matched            {stats['register_outputs_mapped'][0]} of "
                 f"{stats['register_outputs'][0]}")
    lines.append(f"  mapped pins not found by OpenSTA    {mapped_missing}")
    for kind, count in sorted(kinds.items()):
        lines.append(f"  unannotated {kind:<24}{count}")
    lines.append("")
    lines.append(f"{'unit':<12}{'registers':>10}{'reg mW':>10}{'macros':>8}{'macro mW':>10}")
    table = {}
    for kind, unit, count, total in units:
        table.setdefault(unit, {})[kind] = (count, total * milli)
    for unit in sorted(table):
        sequential = table[unit].get("sequential", (0, 0.0))
        macro = table[unit].get("macro", (0, 0.0))
        lines.append(f"{unit:<12}{sequential[0]:>10}{sequential[1]:>10.3f}{macro[0]:>8}"
                     f"{macro[1]:>10.3f}")
    if "total" in groups:
        total = groups["total"][3] * milli
        lines.append("")
        lines.append(f"total {total:.3f} mW against the 20 mW target: "
                     f"{'under' if total < 20.0 else f'over by {total - 20.0:.3f} mW'}")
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
    step = commands.add_parser("summary")
    step.add_argument("--dir", required=True)
    step.add_argument("--schedule", required=True)
    step.add_argument("--case", required=True)
    step.add_argument("--netlist", required=True)
    arguments = parser.parse_args()
    if arguments.command == "build":
        return build(arguments)
    if arguments.command == "summary":
        return summary(arguments)
    return activity(arguments)


if __name__ == "__main__":
    sys.exit(main())
