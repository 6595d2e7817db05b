#!/usr/bin/env python3
"""Gating equivalence: reference run and trace comparison"""
import argparse
import os
import subprocess
import sys

# Plusargs of the gated run that the reference leaves out
DROPPED = ("+gate_", "+buf_sleeps", "+drx_min_sleeps", "+trace", "+equiv_")

# GATE_CFG, the one register that the two runs set apart
GATE_CFG = "084"


def reference(pid, folder):
    with open(f"/proc/{pid}/cmdline", "rb") as handle:
        arguments = [a.decode() for a in handle.read().split(b"\0") if a]
    executable = os.readlink(f"/proc/{pid}/exe")

    # Clear GATING after every other setting, and expect no sleep
    kept = []
    stim_set = None
    for argument in arguments[1:]:
        if argument.startswith(DROPPED):
            continue
        if argument.startswith("+stim_set="):
            stim_set = argument[len("+stim_set="):]
            continue
        kept.append(argument)
    settings = [stim_set] if stim_set else []
    settings.append("setup.registers.GATE_CFG=0")
    kept += ["+stim_set=" + ";".join(settings), "+drx_min_sleeps=0", "+trace=trace.txt"]

    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "sim.log")
    print(f"gate_equiv: reference in {folder}, log {log}", flush=True)
    with open(log, "w") as handle:
        handle.write(" ".join([executable] + kept) + "\n")
        handle.flush()
        code = subprocess.call([executable] + kept, cwd=folder, stdout=handle,
                               stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    for line in text.splitlines():
        if "TEST " in line or "ERROR" in line:
            print(f"gate_equiv: reference: {line}", flush=True)
    return 0 if passed else 1


def read_trace(path, apb_order, untimed_all):
    timed = []
    ordered = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind in ("R", "W") and fields[2] == GATE_CFG:
                continue
            # Register accesses and IRQ falls follow the testbench's own APB traffic
            untimed = untimed_all or (apb_order and (kind in ("R", "W")
                                                     or (kind == "I" and fields[2] == "0")))
            # Each kind keeps its own order, because a shift in time can interleave kinds differently
            if untimed:
                ordered.append((kind, " ".join([kind] + fields[2:])))
            else:
                timed.append(line.strip())
    return timed, ordered


def first_difference(name, reference_lines, gated_lines):
    for index, (expected, seen) in enumerate(zip(reference_lines, gated_lines)):
        if expected != seen:
            print(f"gate_equiv: {name} item {index}: expected '{expected}', seen '{seen}'")
            return 1
    if len(reference_lines) != len(gated_lines):
        print(f"gate_equiv: {name}: {len(reference_lines)} items in the reference, "
              f"{len(gated_lines)} gated")
        return 1
    return 0


def shifts(reference_path, gated_path):
    """Cycle shift of each beat of the gated run from the same beat of the reference"""
    found = []
    for path in (reference_path, gated_path):
        with open(path) as handle:
            found.append([line.split() for line in handle if line.startswith("B ")])
    return [int(seen[1]) - int(expected[1]) for expected, seen in zip(*found)
            if expected[2:] == seen[2:]]


def compare(reference_path, gated_path, apb_order, untimed_all):
    if not os.path.isfile(reference_path) or not os.path.isfile(gated_path):
        print("gate_equiv: a trace is missing")
        return 1
    reference_timed, reference_ordered = read_trace(reference_path, apb_order, untimed_all)
    gated_timed, gated_ordered = read_trace(gated_path, apb_order, untimed_all)
    print(f"gate_equiv: {len(reference_timed)} timed and {len(reference_ordered)} ordered items "
          f"in the reference, {len(gated_timed)} and {len(gated_ordered)} gated", flush=True)
    beats = sum(1 for line in reference_timed if line.startswith("B "))
    beats += sum(1 for kind, _ in reference_ordered if kind == "B")
    if not reference_timed and not reference_ordered:
        print("gate_equiv: the reference trace is empty")
        return 1
    failed = first_difference("timed", reference_timed, gated_timed)
    for kind in sorted({kind for kind, _ in reference_ordered + gated_ordered}):
        failed |= first_difference(f"ordered {kind}",
                                   [item for k, item in reference_ordered if k == kind],
                                   [item for k, item in gated_ordered if k == kind])
    moved = shifts(reference_path, gated_path)
    if moved:
        print(f"gate_equiv: beats of the gated run moved by {min(moved)} to {max(moved)} cycles, "
              f"the first by {moved[0]}, {sum(1 for m in moved if m)} of {len(moved)} moved")
    print(f"gate_equiv: {'differs' if failed else 'equal'}, {beats} beats")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("reference")
    run.add_argument("pid", type=int)
    run.add_argument("folder")
    check = commands.add_parser("compare")
    check.add_argument("reference")
    check.add_argument("gated")
    check.add_argument("--apb-order", action="store_true",
                       help="compare register accesses and IRQ falls in order, not by cycle")
    check.add_argument("--untimed", action="store_true",
                       help="compare every item in order, not by cycle")
    options = parser.parse_args()
    if options.command == "reference":
        return reference(options.pid, options.folder)
    return compare(options.reference, options.gated, options.apb_order, options.untimed)


if __name__ == "__main__":
    sys.exit(main())
