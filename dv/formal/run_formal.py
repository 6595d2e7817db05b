#!/usr/bin/env python3
"""Formal property runner"""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "formal")
BUILD = os.path.join(ROOT, "build", "formal")
TABLE = os.path.join(HERE, "properties.tsv")
TOOLS = ("sby", "yosys", "yosys-abc", "yices-smt2")
ENGINES = {
    "pdr": ("prove", "abc pdr"),
    "bmc": ("bmc", "smtbmc yices"),
    "induction": ("prove", "smtbmc yices"),
}

# Solver processes per run, because smtbmc proves the base case and the step in parallel
CORES = {"pdr": 1, "bmc": 1, "induction": 2}
SLOTS = threading.Condition()
FREE = [3]
CPUS = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 2


class Check:
    def __init__(self, fields, where):
        (self.harness, self.unit, self.label, helpers, self.engine, depth,
         self.timeout) = fields
        self.helpers = [] if helpers == "-" else helpers.split(",")
        if self.engine not in ENGINES or not depth.isdigit() or not self.timeout.isdigit():
            raise SystemExit(f"{where}: bad engine, depth or time limit")
        self.depth = int(depth)
        self.timeout = int(self.timeout)
        self.name = f"{self.harness}.{self.label}"
        self.result = "ERROR"
        self.seconds = 0.0


def load_harnesses():
    """Harness name to top module, parameters, sources and extra script lines"""
    harnesses = {}
    with open(os.path.join(HERE, "harnesses.tsv")) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split("\t")]
            if len(fields) != 5:
                raise SystemExit(f"harnesses.tsv:{number}: expected 5 columns")
            name, top, parameters, sources, script = fields
            harnesses[name] = {
                "top": top,
                "parameters": [] if parameters == "-" else parameters.split(),
                "sources": sources.split(),
                "script": [] if script == "-" else [s.strip() for s in script.split(";")],
            }
    return harnesses


def load_checks(harnesses):
    checks = []
    with open(TABLE) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split("\t")]
            where = f"properties.tsv:{number}"
            if len(fields) != 7:
                raise SystemExit(f"{where}: expected 7 tab-separated columns, got {len(fields)}")
            check = Check(fields, where)
            if check.harness not in harnesses:
                raise SystemExit(f"{where}: unknown harness {check.harness}")
            checks.append(check)
    return checks


def expand_sources(sources):
    """Reader options, source files and include folders from the harness list"""
    files = []
    folders = []
    for source in sources:
        if source.startswith("--"):
            files.insert(0, source)
        elif source.startswith("+incdir+"):
            folders.append(os.path.join(ROOT, source[len("+incdir+"):]))
        else:
            files.append(os.path.join(ROOT, source))
    return files, folders


def write_sby(check, harness, folder):
    mode, engine = ENGINES[check.engine]
    files, folders = expand_sources(harness["sources"])
    read = ["read_slang", "-D", "FORMAL", "--top", harness["top"]]
    read += [f"-G {parameter}" for parameter in harness["parameters"]]
    read += [f"-I {include}" for include in folders]
    read += files
    lines = ["[options]", f"mode {mode}"]
    if check.engine != "pdr":
        lines.append(f"depth {check.depth}")
    lines += ["", "[engines]", engine, "", "[script]", " ".join(read),
              f"prep -top {harness['top']}", "flatten"]
    lines += harness["script"]
    # Keep the assertion under test and its helper invariants, every assumption stays
    kept = f"c:*{check.label}" + "".join(f" c:*{label} %u" for label in check.helpers)
    lines.append(f"chformal -assert -remove t:$check {kept} %d")
    lines.append(f"select -assert-count {1 + len(check.helpers)} t:$check {kept} %i")
    lines.append("")
    path = os.path.join(folder, f"{check.name}.sby")
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return path


def run(check, harness):
    folder = os.path.join(BUILD, check.harness)
    os.makedirs(folder, exist_ok=True)
    sby = write_sby(check, harness, folder)
    log = os.path.join(folder, f"{check.name}.log")
    cores = CORES[check.engine]
    with SLOTS:
        SLOTS.wait_for(lambda: FREE[0] >= cores)
        FREE[0] -= cores
    start = time.time()
    try:
        with open(log, "w") as handle:
            process = subprocess.Popen(["sby", "-f", sby], cwd=folder, stdout=handle,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
            try:
                process.wait(timeout=check.timeout)
            except subprocess.TimeoutExpired:
                # Stop the solvers that sby started as well
                os.killpg(process.pid, signal.SIGTERM)
                process.wait()
                check.result = "TIMEOUT"
    finally:
        check.seconds = time.time() - start
        with SLOTS:
            FREE[0] += cores
            SLOTS.notify_all()
    if check.result == "TIMEOUT":
        return check
    with open(log, errors="replace") as handle:
        text = handle.read()
    done = re.findall(r"DONE \((\w+), rc=", text)
    check.result = done[-1] if done else "ERROR"
    return check


def verdict(check):
    """Proved, bounded or undecided, from the result and the engine"""
    if check.result != "PASS":
        return "failed" if check.result == "FAIL" else "undecided"
    return "bounded" if check.engine == "bmc" else "proved"


def reach(check):
    if check.engine == "pdr":
        return "unbounded"
    if check.engine == "induction":
        return f"unbounded (k = {check.depth})"
    return f"{check.depth} cycles"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="harness or harness.label prefixes")
    parser.add_argument("-j", "--jobs", type=int,
                        default=int(os.environ.get("SNP_FORMAL_JOBS", 0)) or max(2, CPUS // 4),
                        help="solver processes at a time, a quarter of the cores by default")
    arguments = parser.parse_args()

    # Check the tools first
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: missing {', '.join(missing)}", flush=True)
        return 1

    harnesses = load_harnesses()
    checks = load_checks(harnesses)
    if arguments.patterns:
        checks = [c for c in checks if any(c.name.startswith(p) for p in arguments.patterns)]
    if not checks:
        print("formal: no property selected", flush=True)
        return 1
    os.makedirs(BUILD, exist_ok=True)
    FREE[0] = max(arguments.jobs, 2)
    print(f"formal: {len(checks)} properties on {arguments.jobs} jobs", flush=True)

    # Run the properties
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run, check, harnesses[check.harness]) for check in checks]
        for future in concurrent.futures.as_completed(futures):
            check = future.result()
            print(f"{check.result:8} {check.name:44} {check.engine:9} {reach(check):20} "
                  f"{check.seconds:6.1f} s", flush=True)

    # Write the results table
    with open(os.path.join(BUILD, "results.tsv"), "w") as handle:
        handle.write("unit\tharness\tproperty\tengine\tdepth\tresult\tseconds\n")
        for check in checks:
            handle.write(f"{check.unit}\t{check.harness}\t{check.label}\t{check.engine}\t"
                         f"{reach(check)}\t{check.result}\t{check.seconds:.1f}\n")

    # Count the verdicts, with the depth of every bounded proof
    counts = {key: [c for c in checks if verdict(c) == key]
              for key in ("proved", "bounded", "failed", "undecided")}
    depths = sorted({c.depth for c in counts["bounded"]})
    print(f"formal: {len(counts['proved'])} proved, {len(counts['bounded'])} bounded"
          + (f" (depth {', '.join(map(str, depths))})" if depths else "")
          + f", {len(counts['failed'])} failed, {len(counts['undecided'])} undecided "
          f"in {time.time() - start:.0f} s", flush=True)
    failed = counts["failed"] + counts["undecided"]
    for check in failed:
        print(f"formal: {check.name} {check.result}, see "
              f"{os.path.relpath(os.path.join(BUILD, check.harness, check.name + '.log'), ROOT)}",
              flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
