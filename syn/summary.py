#!/usr/bin/env python3
"""Synthesis timing summary"""
import argparse
import json
import re
import sys
from collections import OrderedDict

CORNERS = ("slow", "fast")
SECTIONS = ["design"] + [f"{corner} {part}" for corner in CORNERS
                         for part in ("setup", "hold", "paths", "failing", "hold failing")] + ["end"]
NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?|INF|-INF)"
PATH = re.compile(rf"(path|hold|fail) {NUMBER} (\d+) (\d+) {NUMBER} (\d+) (\S+) (\S+)$")
SLACK = re.compile(rf"(worst slack|tns) (max|min) {NUMBER}$")
ALSO = re.compile(rf"also {NUMBER} (\S+) (\S+)$")
DESIGN = re.compile(r"(cells|buffers|macros|area|registers|unclocked) ([0-9.]+)$")
RAM_MAX_BITS = 4096
DRC_METRIC = "detailedroute__route__drc_errors"

# Check no slack of the synthesized netlist, which has neither fanout buffers
# nor wire, and no hold before the clock tree is built
SLACK_CHECKS = {"synth": (), "place": ("setup",), "route": ("setup", "hold")}


def fail(message):
    print(f"summary: {message}")
    sys.exit(1)


def parse(path):
    sections = OrderedDict()
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("### "):
                current = line[4:]
                if current not in SECTIONS or current in sections:
                    fail(f"line {number}: unexpected section '{current}'")
                sections[current] = []
                continue
            if current is None or not line.strip():
                continue
            if line.startswith("Warning"):
                print(f"  {line}")
                continue
            for pattern in (PATH, ALSO, SLACK, DESIGN):
                match = pattern.match(line)
                if match:
                    sections[current].append(match.groups())
                    break
            else:
                fail(f"line {number}: cannot parse '{line}'")
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        fail(f"missing section {', '.join(missing)} in {path}")
    return sections


def field(section, rows, name, mode=None):
    for row in rows:
        if row[0] == name and (mode is None or row[1] == mode):
            return row[-1]
    fail(f"section '{section}' has no {name} {mode or ''}")


# Strip bit indices and cell suffixes so a bus counts once
def group_name(pin):
    name = re.sub(r"\[\d+\]", "", pin)
    name = re.sub(r"\$_[A-Z0-9_]+_", "", name)
    return re.sub(r"/[A-Z_0-9]+$", "", name)


# Hold inferred RAMs to the flow's limit, which the config raises for ROMs
def check_memories(path):
    try:
        with open(path) as handle:
            modules = json.load(handle)["modules"]
    except (OSError, ValueError, KeyError) as error:
        return [f"cannot read the memory list {path}: {error}"]
    large = []
    for module, info in modules.items():
        for name, cell in info["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            parameters = cell["parameters"]
            rows, width = int(parameters["SIZE"], 2), int(parameters["WIDTH"], 2)
            if int(parameters["WR_PORTS"], 2) > 0 and rows * width > RAM_MAX_BITS:
                large.append(f"{module} {name} {rows}x{width}")
    if large:
        return ["RAM over %d bits outside the macro wrapper: %s" % (RAM_MAX_BITS, "; ".join(large))]
    return []


# Read the violation count that detailed routing leaves in its metrics
def route_violations(path):
    try:
        with open(path) as handle:
            metrics = json.load(handle)
    except (OSError, ValueError) as error:
        return None, f"cannot read the routing metrics {path}: {error}"
    if not isinstance(metrics, dict) or not isinstance(metrics.get(DRC_METRIC), int):
        return None, f"no {DRC_METRIC} in {path}"
    return metrics[DRC_METRIC], None


# Check the worst slack of one corner, where a slack of INF means no path was timed
def slack_problem(corner, check, text):
    if text in ("INF", "-INF"):
        return f"no {check} path was timed at the {corner} corner"
    if float(text) < 0:
        return f"negative {check} slack {float(text):.3f} ns at the {corner} corner"
    return None


def print_failing(corner, check, rows):
    groups = OrderedDict()
    for row in rows:
        start, end = row[-2:]
        key = (group_name(start), group_name(end))
        if row[0] == "fail":
            groups[key] = [0, float(row[1]), int(row[2]), int(row[3]), float(row[4])]
        elif key not in groups:
            fail(f"{check} endpoint {end} at the {corner} corner has no group")
        groups[key][0] += 1
    print(f"failing {check} endpoints at the {corner} corner: {len(rows)} in {len(groups)} groups "
          "(worst slack, levels, buffers, slowest stage, endpoints):")
    for (start, end), (count, slack, levels, buffers, stage) in groups.items():
        print(f"  {slack:8.3f} {levels:4d} {buffers:4d} {stage:7.3f} x{count:<5d} {start} -> {end}")


def main():
    parser = argparse.ArgumentParser(description="Summarize and check a timing report")
    parser.add_argument("report", help="summary lines written by sta.tcl")
    parser.add_argument("memories", help="mem.json of the synthesis run")
    parser.add_argument("--stage", choices=SLACK_CHECKS, required=True)
    parser.add_argument("--route-metrics", help="metrics of the detailed routing step")
    args = parser.parse_args()
    if args.stage == "route" and not args.route_metrics:
        fail("the route stage needs --route-metrics")
    problems = check_memories(args.memories)
    sections = parse(args.report)

    # Print size
    design = sections["design"]
    cells = int(field("design", design, "cells"))
    buffers = int(field("design", design, "buffers"))
    macros = int(field("design", design, "macros"))
    area = float(field("design", design, "area"))
    registers = int(field("design", design, "registers"))
    unclocked = int(field("design", design, "unclocked"))
    print(f"cells {cells} (buffers {buffers}), registers {registers}, macros {macros}, "
          f"area {area / 1e6:.3f} mm2")
    if unclocked:
        problems.append(f"{unclocked} registers have no clock")

    # Print slack per corner
    print(f"{'corner':8}{'setup WNS':>12}{'setup TNS':>14}{'hold WNS':>12}{'hold TNS':>12}")
    worst = {}
    for corner in CORNERS:
        setup = sections[f"{corner} setup"]
        hold = sections[f"{corner} hold"]
        worst[corner, "setup"] = field(corner, setup, 'worst slack', 'max')
        worst[corner, "hold"] = field(corner, hold, 'worst slack', 'min')
        print(f"{corner:8}{worst[corner, 'setup']:>12}"
              f"{field(corner, setup, 'tns', 'max'):>14}"
              f"{worst[corner, 'hold']:>12}"
              f"{field(corner, hold, 'tns', 'min'):>12}")

    # Print worst paths
    for corner in CORNERS:
        rows = sections[f"{corner} paths"]
        if not any(row[0] == "path" for row in rows):
            fail(f"no setup paths at the {corner} corner")
        print(f"worst paths at the {corner} corner (slack, levels, buffers, slowest stage, fanout):")
        for kind, slack, levels, buffers, stage, fanout, start, end in rows:
            label = "setup" if kind == "path" else "hold"
            print(f"  {label} {float(slack):8.3f} {int(levels):4d} {int(buffers):4d} {float(stage):7.3f} "
                  f"{int(fanout):5d}  {start} -> {end}")

    # Group failing endpoints
    for corner in CORNERS:
        for check, section in (("setup", f"{corner} failing"), ("hold", f"{corner} hold failing")):
            print_failing(corner, check, sections[section])

    # Check the slack and the routing of this stage
    for corner in CORNERS:
        for check in SLACK_CHECKS[args.stage]:
            problem = slack_problem(corner, check, worst[corner, check])
            if problem:
                problems.append(problem)
    unchecked = [check for check in ("setup", "hold") if check not in SLACK_CHECKS[args.stage]]
    if unchecked:
        verb = "is" if len(unchecked) == 1 else "are"
        print(f"{' and '.join(unchecked)} slack {verb} not checked at the {args.stage} stage")
    if args.stage == "route":
        violations, problem = route_violations(args.route_metrics)
        if problem:
            problems.append(problem)
        else:
            print(f"router DRC violations {violations}")
            if violations:
                problems.append(f"{violations} router DRC violations")
    if problems:
        for problem in problems:
            print(f"summary: {problem}")
        sys.exit(1)
    print(f"summary: {args.stage} checks pass")


if __name__ == "__main__":
    main()
