#!/usr/bin/env python3
"""Power flow steps: traced build, activity by RTL name, and the budget report"""
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import run_tests  # noqa: E402

CYCLE_NS = 1e3 / 76.8

# Rows of the budget of the full-allocation slot, in mW, with the parts of the
# hierarchy that each row holds. A part belongs to the row of its longest
# listed prefix, and the top level itself is ".".
BUDGET = [
    ("strobe-clocked group, gate control, APB front end", 0.5,
     [".", "u_seq/u_time", "u_seq/u_drx", "u_csr/u_apb"]),
    ("clock tree from the root to the sinks of every open gate", 2.0, []),
    ("snp_fe, both antennas", 1.5, ["u_fe"]),
    ("snp_fft input buffer", 2.0,
     ["u_fft/u_sched/u_buffer_low", "u_fft/u_sched/u_buffer_high"]),
    ("snp_fft, SDF and twiddles", 4.0, ["u_fft"]),
    ("snp_grid", 1.5, ["u_grid"]),
    ("snp_rs", 0.2, ["u_rs"]),
    ("snp_chest", 2.5, ["u_chest"]),
    ("snp_eq with its output FIFO", 3.5, ["u_eq"]),
    ("snp_seq, snp_csr, snp_trk", 1.3, ["u_seq", "u_csr", "u_trk"]),
    ("margin, held by the units without a row", 1.0, ["u_pss", "u_sss"]),
]
TOTAL_BUDGET = 20.0


def build(arguments):
    """Build the top-level testbench with SAIF tracing and the macro models."""
    bench = run_tests.Test("top", ["power", "tb_top", "dv/tb/top/tb_top.f", "-", "0", "must-pass"],
                           "power")
    bench.build_dir = arguments.build_dir
    recorder = os.path.join(os.path.dirname(os.path.normpath(arguments.build_dir)),
                            "tb_gl_unit_record.sv")
    if os.system(f"python3 {ROOT}/syn/gl_unit.py recorder --out {recorder}") != 0:
        return 1
    bench.sources.append(os.path.abspath(recorder))
    run_tests.VERILATOR_FLAGS.extend([
        "--trace-saif", "--trace-underscore", "--trace-max-array", "4096", "--trace-max-width",
        "4096", "+define+SNP_RAM_MACRO_MODEL"])

    # Skip the build when the binary is newer than every source and this script
    binary = os.path.join(arguments.build_dir, "sim")
    sources = [token for token in run_tests.build_arguments(bench) if os.path.isfile(token)]
    sources += run_tests.glob.glob(os.path.join(ROOT, "rtl", "lint", "*.vlt")) + [__file__]
    if os.path.isfile(binary) and \
            all(os.path.getmtime(source) < os.path.getmtime(binary) for source in sources):
        print("power: the traced testbench is up to date", flush=True)
        return 0
    print(f"power: building the traced testbench in {arguments.build_dir}", flush=True)
    return 0 if run_tests.build(bench, arguments.jobs) else 1


def window_of(log_path):
    """Window edges in ps, its samples and the registers read around it."""
    text = open(log_path, errors="replace").read()
    opened = re.search(r"power: window opens at sample (\d+), ([\d.]+) ns", text)
    closed = re.search(r"power: window closes after (\d+) cycles, [\d.]+ ns to ([\d.]+) ns, "
                       r"sample (\d+), \d+ beats accepted, (\d+) errors", text)
    if not opened or not closed:
        raise SystemExit(f"power: no complete window in {log_path}")
    reads = {}
    for address, value, when in re.findall(r"power: read (\w+) = (\d+) (before|after)", text):
        reads.setdefault(address, {})[when] = int(value)
    return {"begin": round(float(opened.group(2)) * 1000), "end": round(float(closed.group(2)) * 1000),
            "cycles": int(closed.group(1)), "samples": (int(opened.group(1)), int(closed.group(3))),
            "errors": int(closed.group(4)), "reads": reads}


def read_saif(path, header):
    """Every signal bit of a Verilator SAIF file as (scope path, name, T1, TC),
    one line at a time, with the header values put in header."""
    scope, frames = [], []
    signal = re.compile(r"^\((\S+) ((?:\(T[01ZXBC] \d+\) ?)+)\)$")
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if text.startswith("(INSTANCE "):
                scope.append(re.sub(r"\\(.)", r"\1", text[len("(INSTANCE "):]))
                frames.append("INSTANCE")
            elif text in ("(NET", "(PORT", "(SAIFILE"):
                frames.append(text)
            elif text == ")":
                if frames.pop() == "INSTANCE":
                    scope.pop()
            elif signal.match(text):
                name, values = signal.match(text).groups()
                values = dict(re.findall(r"\((T[01ZXBC]) (\d+)\)", values))
                yield ("/".join(scope), re.sub(r"\\(.)", r"\1", name), int(values.get("T1", 0)),
                       int(values.get("TC", 0)))
            elif re.match(r"^\((\w+) (.*)\)$", text):
                key, value = re.match(r"^\((\w+) (.*)\)$", text).groups()
                header[key] = value
            elif text and not text.startswith("//"):
                raise SystemExit(f"power: cannot parse line {number} of {path}: {text[:80]}")


def activity(arguments):
    window = window_of(arguments.log)
    duration = window["end"] - window["begin"]
    # Name every bit by its path below the design with dots. The dump counts
    # toggles from its start but T1 from time zero, so the duty is clamped.
    header = {}
    bits = {}
    ports = []
    for scope, name, t1, tc in read_saif(arguments.saif, header):
        if scope == arguments.scope:
            ports.append((name, min(t1, duration), tc))
        if scope == arguments.scope or scope.startswith(arguments.scope + "/"):
            path = scope[len(arguments.scope) + 1:].replace("/", ".")
            bits[f"{path}.{name}" if path else name] = (tc / (duration / 1000.0),
                                                        min(t1 / duration, 1.0))

    if header.get("TIMESCALE") != "1ps" or not bits:
        raise SystemExit(f"power: {arguments.saif} has no design signals or a timescale other "
                         f"than 1ps")
    print(f"power: {len(bits)} signal bits of the design in the dump, window of "
          f"{window['cycles']} cycles", flush=True)

    # Give the nets of a netlist simulation their netlist names again
    if arguments.names:
        names = dict(line.split() for line in open(arguments.names))
        renamed = {}
        for key, value in bits.items():
            match = re.match(r"^(gl_net_\d+)$", key)
            renamed[names[key] if match else key] = value
        bits = renamed

    # Add the flat names that synthesis gives to unpacked arrays, whose left
    # element lands in the most significant word: x[e][b] is x[(H - e) * W + b]
    arrays = {}
    for key in bits:
        match = re.match(r"^(.*)\[(\d+)\]\[(\d+)\]$", key)
        if match:
            arrays.setdefault(match.group(1), []).append((int(match.group(2)),
                                                          int(match.group(3)), key))
    for base, members in arrays.items():
        high = max(element for element, _, _ in members)
        width = max(bit for _, bit, _ in members) + 1
        for element, bit, key in members:
            bits.setdefault(f"{base}[{(high - element) * width + bit}]", bits[key])

    with open(arguments.out, "w") as handle:
        for key, (density, duty) in bits.items():
            handle.write(f"{key} {density:.6g} {duty:.6g}\n")

    # Write the ports again under the design alone, with the window as the
    # duration, because read_saif takes one top instance
    with open(arguments.ports_saif, "w") as handle:
        handle.write(f'(SAIFILE\n(SAIFVERSION "2.0")\n(DIVIDER / )\n(TIMESCALE 1ps)\n'
                     f"(DURATION {duration})\n")
        for name in arguments.scope.split("/"):
            handle.write(f"(INSTANCE {name}\n")
        handle.write("(NET\n")
        for name, t1, tc in ports:
            escaped = re.sub(r"([\[\]\\/])", r"\\\1", name)
            handle.write(f"({escaped} (T0 {duration - t1}) (T1 {t1}) (TC {tc}))\n")
        handle.write(")" * (arguments.scope.count("/") + 3) + "\n")
    with open(arguments.window, "w") as handle:
        handle.write(f"{window}\n")
    return 0


def buffer_energy(paths, cell, slew, load):
    """Mean internal energy of one transition of a buffer, in pJ, and its input
    capacitance and leakage, from the Liberty tables at one slew and load."""
    text = ""
    for path in paths:
        whole = open(path, errors="replace").read()
        start = whole.find(f"cell ({cell})")
        if start < 0:
            start = whole.find(f'cell ("{cell}")')
        if start >= 0:
            text = whole[start:whole.find("\n  cell", start + 1)]
            break
    if not text:
        raise SystemExit(f"power: no cell {cell} in the Liberty files")
    capacitance = float(re.search(r"pin \(\"?A\"?\)\s*\{[^}]*?\bcapacitance\s*:\s*([\d.eE+-]+)",
                                  text).group(1))
    leakage = float(re.search(r"cell_leakage_power\s*:\s*([\d.eE+-]+)", text).group(1))
    energies = []
    for table in re.finditer(r"(?:rise|fall)_power\s*\([^)]*\)\s*\{(.*?)\}", text, re.S):
        body = table.group(1)
        axes = [[float(value) for value in axis.split(",")]
                for axis in re.findall(r"index_\d\s*\(\s*\"([^\"]+)\"", body)]
        rows = [[float(value) for value in row.split(",")]
                for row in re.findall(r"\"([^\"]+)\"", body[body.find("values"):])]
        energies.append(interpolate(axes, rows, (slew, load)))
    return sum(energies) / len(energies), capacitance, leakage


def interpolate(axes, rows, point):
    """Bilinear value of a table, clamped to its ends."""
    weights = []
    for axis, value in zip(axes, point):
        low = max(0, min(len(axis) - 2, sum(1 for edge in axis if edge <= value) - 1))
        fraction = min(max((value - axis[low]) / (axis[low + 1] - axis[low]), 0.0), 1.0)
        weights.append((low, fraction))
    (row, row_weight), (column, column_weight) = weights
    top = rows[row][column] * (1 - column_weight) + rows[row][column + 1] * column_weight
    bottom = rows[row + 1][column] * (1 - column_weight) + rows[row + 1][column + 1] * column_weight
    return top * (1 - row_weight) + bottom * row_weight


def clock_tree(nets, area, arguments):
    """Buffers, rate and power of an estimated clock tree on every clock net.

    One buffer per fanout sinks at every level up to a single root, each
    switching at its net's rate, with wire for every sink and buffer input at
    the square root of the core area per sink.
    """
    all_sinks = sum(sinks for _, sinks, _, _ in nets)
    wire = (area / (arguments.utilization / 100.0) / max(all_sinks, 1)) ** 0.5
    wire_load = wire * arguments.wire_cap
    estimates = []
    for name, sinks, sink_load, edges in nets:
        count, buffers = sinks, 0
        while count > 1 or buffers == 0:
            count = -(-count // arguments.fanout)
            buffers += count
        leaf_load = sink_load / sinks * arguments.fanout + arguments.fanout * wire_load
        energy, capacitance, leakage = buffer_energy(arguments.liberty, arguments.clock_buffer,
                                                     arguments.slew, leaf_load)
        # Add the sink pins of the ungated clock, which a port drives
        load = buffers * capacitance + (sinks + buffers) * wire_load
        if name == "clk":
            load += sink_load
        rate = 2 * edges / (CYCLE_NS * 1e-9)
        watts = buffers * energy * 1e-12 * rate + 0.5 * load * 1e-12 * arguments.voltage ** 2 \
            * rate + buffers * leakage * 1e-12
        estimates.append((name, sinks, buffers, edges, watts))
    return estimates, wire


def row_of(part):
    """Row of the budget whose longest prefix holds a part, or None."""
    best, length = None, -1
    for row, (_, _, prefixes) in enumerate(BUDGET):
        for prefix in prefixes:
            if (part == prefix or part.startswith(prefix + "/")) and len(prefix) > length:
                best, length = row, len(prefix)
    return best


def read_power(path, arguments, failures):
    """Parts of one OpenROAD session summed into the budget rows and units"""
    values = {"part": [], "clock_net": []}
    done = False
    for line in open(path):
        fields = line.split()
        if fields == ["done"]:
            done = True
        elif fields[0] in ("part", "clock_net"):
            values[fields[0]].append(fields[1:])
        else:
            values[fields[0]] = fields[1:]
    if not done:
        failures.append(f"the OpenROAD session of {os.path.basename(path)} did not finish")
        return None
    prefix = arguments.part_prefix

    # Sum the parts into the rows of the budget
    rows = [[0, 0, 0.0, 0, 0.0, 0.0] for _ in range(len(BUDGET) + 1)]
    units = {}
    for part, cells, registers, bits, macros, _, _, _, total in values["part"]:
        # Read a kept module inside a flattened one (u_fft/u_sched.u_buffer_low) as a path
        part = part.replace(".", "/") if part != "." else part
        if prefix and part != "@clock":
            part = prefix if part == "." else f"{prefix}/{part}"
        row = 1 if part == "@clock" else row_of(part)
        for index, value in enumerate((int(cells), int(registers), float(bits), int(macros),
                                       float(total))):
            rows[len(BUDGET) if row is None else row][index] += value
        name = {".": "top level", "@clock": "clock drivers"}.get(part, part.split("/")[0])
        unit = units.setdefault(name, [0, 0.0, 0.0])
        unit[0] += int(registers)
        unit[1] += float(bits)
        unit[2] += float(total)
    nets = [(name, int(sinks), float(load), float(edges))
            for name, sinks, load, edges in values["clock_net"]]
    estimates, wire = clock_tree(nets, float(values["area"][0]), arguments)
    tree = sum(watts for *_, watts in estimates)
    rows[1][4] += tree
    measured = float(values["design"][3])
    parts_sum = sum(row[4] for row in rows) - tree
    if abs(parts_sum - measured) > 0.001 * max(measured, 1e-9):
        failures.append(f"the parts add up to {parts_sum * 1e3:.3f} mW, the design to "
                        f"{measured * 1e3:.3f} mW in {os.path.basename(path)}")
    matched, total_nets, missing = (int(value) for value in values["nets"])
    macro_pins, macro_missing = (int(value) for value in values["macro_pins"])
    return {"values": values, "rows": rows, "units": units, "estimates": estimates, "wire": wire,
            "tree": tree, "measured": measured, "total": measured + tree, "matched": matched,
            "nets": total_nets, "missing": missing, "macro_pins": macro_pins,
            "macro_missing": macro_missing}


def report(arguments):
    folder = arguments.dir
    failures = []
    window = eval(open(os.path.join(folder, "window.txt")).read(), {})

    # The netlist simulation gives the figure of record, and the activity
    # that OpenSTA propagates from the annotated RTL names the second column
    primary = read_power(os.path.join(folder, "power.txt"), arguments, failures)
    second = None
    if arguments.propagated:
        second = read_power(arguments.propagated, arguments, failures)
    if primary is None or (arguments.propagated and second is None):
        for failure in failures:
            print(f"FAIL: {failure}")
        return 1
    if arguments.propagated:
        if primary["missing"]:
            failures.append(f"{primary['missing']} driven nets have no value in the netlist "
                            f"simulation")
        if primary["matched"] == 0:
            failures.append("no net matched the netlist simulation")
        if second["matched"] == 0:
            failures.append("no net matched an RTL signal")
        if second["macro_missing"]:
            failures.append(f"{second['macro_missing']} macro pins have no simulated port")
    else:
        failures.append("no netlist simulation of this design, so the figures are propagated "
                        "from the annotated RTL names alone")
        if primary["matched"] == 0:
            failures.append("no net matched an RTL signal")
        if primary["macro_missing"]:
            failures.append(f"{primary['macro_missing']} macro pins have no simulated port")
    values = primary["values"]

    lines = [f"Power of schedule {arguments.schedule} at the typical corner, in mW",
             f"netlist {arguments.netlist}, RTL commit {arguments.commit}",
             f"window of {window['cycles']} cycles, samples {window['samples'][0]} to "
             f"{window['samples'][1]}",
             f"{values['buffers_removed'][0]} synthesis buffers removed, "
             f"{values['slew_capped'][0]} driver slews capped at {arguments.slew_cap} ns"]
    if second:
        lines += [f"netlist column: {primary['matched']} of {primary['nets']} nets annotated "
                  f"from the zero-delay netlist simulation, glitches left out",
                  f"propagated column: {second['matched']} nets and {second['macro_pins']} macro "
                  f"pins annotated from the RTL simulation, "
                  f"{second['values']['buffered_drivers'][0]} drivers behind removed buffers, "
                  f"the rest propagated by OpenSTA"]
        if arguments.replay:
            lines.append(open(arguments.replay).read().strip())
    else:
        lines += [f"{primary['matched']} of {primary['nets']} nets and {primary['macro_pins']} "
                  f"macro pins annotated from the RTL simulation, the rest propagated",
                  f"{values['buffered_drivers'][0]} drivers behind removed buffers annotated "
                  f"from their named nets"]
    lines.append("")
    if arguments.schedule == "ssb":
        slept, records = window["reads"].get("0cc", {}), window["reads"].get("0a4", {})
        if "before" in slept and "after" in slept:
            asleep = slept["after"] - slept["before"]
            samples = window["samples"][1] - window["samples"][0]
            lines.insert(3, f"asleep {asleep} of {samples} samples ({100.0 * asleep / samples:.1f} %)"
                         f", from DRX_SLEPT")
            if asleep <= 0:
                failures.append("the block never slept in the window")
        else:
            failures.append("no DRX_SLEPT reads around the window")
        if "before" in records and "after" in records:
            written = (records["after"] & 0x3F) - (records["before"] & 0x3F)
            if written != 1:
                failures.append(f"{written} SSB records written in the window, expected 1")
        else:
            failures.append("no MEAS_STATUS reads around the window")

    # Rows of the budget
    rows = primary["rows"]
    other = second["rows"] if second else None
    column = "netlist" if second else "mW"
    lines.append(f"{'budget row':<58}{'budget':>7}{column:>9}{'propagated' if second else '':>11}"
                 f"{'registers':>10}{'clocked':>9}{'macros':>7}")

    def propagated(index):
        return f"{other[index][4] * 1e3:>11.3f}" if other else f"{'':>11}"

    for index, ((name, budget, _), (_, registers, bits, macros, total, _)) in \
            enumerate(zip(BUDGET, rows)):
        lines.append(f"{name:<58}{budget:>7.1f}{total * 1e3:>9.3f}{propagated(index)}"
                     f"{registers:>10}{bits:>9.1f}{macros:>7}")
    cells, registers, bits, macros, unlisted, _ = rows[-1]
    if cells:
        lines.append(f"{'parts without a row':<58}{'':>7}{unlisted * 1e3:>9.3f}"
                     f"{propagated(len(BUDGET))}{registers:>10}{bits:>9.1f}{macros:>7}")
    total, tree, measured = primary["total"], primary["tree"], primary["measured"]
    lines.append(f"{'total':<58}{TOTAL_BUDGET:>7.1f}{total * 1e3:>9.3f}"
                 + (f"{second['total'] * 1e3:>11.3f}" if second else ""))
    lines.append(f"measured {measured * 1e3:.3f} mW plus the clock-tree estimate "
                 f"{tree * 1e3:.3f} mW, {sum(row[1] for row in rows)} flip-flops with "
                 f"{sum(row[2] for row in rows):.1f} clocked per cycle")
    if second:
        lines.append(f"propagated: measured {second['measured'] * 1e3:.3f} mW plus the clock-tree "
                     f"estimate {second['tree'] * 1e3:.3f} mW, "
                     f"{sum(row[2] for row in second['rows']):.1f} clocked per cycle")
    lines.append(f"the clock-tree row holds the estimate and the {rows[1][4] * 1e3 - tree * 1e3:.3f}"
                 f" mW of the cells that drive clock nets")
    lines.append("")

    # Units, with their registers and the register bits clocked per cycle
    lines.append(f"{'unit':<14}{'registers':>10}{'clocked':>9}{column:>9}"
                 f"{'propagated' if second else '':>11}")
    for unit, (registers, bits, watts) in sorted(primary["units"].items(),
                                                 key=lambda item: -item[1][2]):
        extra = f"{second['units'].get(unit, [0, 0.0, 0.0])[2] * 1e3:>11.3f}" if second else ""
        lines.append(f"{unit:<14}{registers:>10}{bits:>9.1f}{watts * 1e3:>9.3f}{extra}")
    lines.append("")

    # Largest clock nets of the estimate
    lines.append(f"clock-tree estimate: one {arguments.clock_buffer} per {arguments.fanout} sinks, "
                 f"{primary['wire']:.1f} um of wire per pin")
    lines.append(f"{'clock net':<60}{'sinks':>7}{'buffers':>8}{'open':>7}{'mW':>8}")
    for name, sinks, buffers, edges, watts in sorted(primary["estimates"],
                                                     key=lambda item: -item[4])[:10]:
        lines.append(f"{name[:59]:<60}{sinks:>7}{buffers:>8}{edges:>7.3f}{watts * 1e3:>8.3f}")
    lines.append("")

    # Targets, on the figure of record
    if arguments.schedule == "full":
        lines.append(f"target under {TOTAL_BUDGET:.0f} mW: "
                     f"{'met' if total * 1e3 < TOTAL_BUDGET else 'missed'}")
    elif os.path.isfile(arguments.reference):
        match = re.search(r"^total\s+[\d.]+\s+([\d.]+)", open(arguments.reference).read(), re.M)
        if match:
            share = 100.0 * total * 1e3 / float(match.group(1))
            lines.append(f"{share:.1f} % of the full-allocation figure, target under 10 %: "
                         f"{'met' if share < 10.0 else 'missed'}")
        limit = TOTAL_BUDGET / 10.0
        lines.append(f"against 10 % of the {TOTAL_BUDGET:.0f} mW budget ({limit:.0f} mW): "
                     f"{'met' if total * 1e3 < limit else 'missed'}")
    for failure in failures:
        lines.append(f"FAIL: {failure}")
    open(os.path.join(folder, "summary.txt"), "w").write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    step = commands.add_parser("build")
    step.add_argument("--build-dir", required=True)
    step.add_argument("--jobs", type=int, default=2)
    step = commands.add_parser("activity")
    step.add_argument("--saif", required=True)
    step.add_argument("--log", required=True)
    step.add_argument("--scope", required=True, help="instance of the design in the dump")
    step.add_argument("--out", required=True)
    step.add_argument("--ports-saif", required=True)
    step.add_argument("--window", required=True)
    step.add_argument("--names", help="simple names of a netlist simulation and the netlist names")
    step = commands.add_parser("report")
    step.add_argument("--dir", required=True)
    step.add_argument("--schedule", required=True)
    step.add_argument("--netlist", required=True)
    step.add_argument("--commit", required=True)
    step.add_argument("--liberty", nargs="+", required=True)
    step.add_argument("--reference", required=True, help="summary of the full-allocation schedule")
    step.add_argument("--part-prefix", default="", help="instance of a unit netlist in the top")
    step.add_argument("--slew-cap", required=True)
    step.add_argument("--propagated", help="OpenROAD summary with the propagated activity")
    step.add_argument("--replay", help="result line of the netlist replay")
    step.add_argument("--clock-buffer", default="sg13g2_buf_16")
    step.add_argument("--fanout", type=int, default=20, help="clock sinks per tree buffer")
    step.add_argument("--slew", type=float, default=0.1, help="clock slew in ns")
    step.add_argument("--wire-cap", type=float, default=1.44812e-4, help="pF per um of clock wire")
    step.add_argument("--utilization", type=float, default=35.0, help="core utilization in percent")
    step.add_argument("--voltage", type=float, default=1.2)
    arguments = parser.parse_args()
    return {"build": build, "activity": activity, "report": report}[arguments.command](arguments)


if __name__ == "__main__":
    sys.exit(main())
