#!/usr/bin/env python3
"""Registered test runner"""
import argparse
import concurrent.futures
import fnmatch
import glob
import os
import shutil
import subprocess
import sys
import time

import flist

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SEED = 12345
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-O2",
    "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
]
RUN_FLAGS = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
STATUSES = ("must-pass", "known-fail")
CPUS = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 2
C_SOURCES = (".c", ".cc", ".cpp")


class Test:
    def __init__(self, bench, fields, where):
        self.bench = bench
        self.name, self.top, sources, plusargs, cycles, self.status = fields
        # A test whose top is "cmd" runs the sources column as a shell command
        self.command = sources if self.top == "cmd" else None
        self.sources = sources.split()
        self.plusargs = [] if plusargs == "-" else plusargs.replace("{root}", ROOT).split()
        if not cycles.isdigit() or self.status not in STATUSES or not self.sources:
            raise SystemExit(f"{where}: bad cycle limit, status or sources")
        self.cycles = int(cycles)
        variant = "+".join(os.path.splitext(os.path.basename(s))[0] for s in self.sources)
        self.build_dir = os.path.join(ROOT, "build", bench, f"{self.top}-{variant}")
        self.run_dir = os.path.join(ROOT, "build", bench, self.name)
        self.result = None
        self.seconds = 0.0


def load_tests():
    tests = []
    tables = glob.glob(os.path.join(ROOT, "dv", "tb", "*", "tests.tsv"))
    tables += glob.glob(os.path.join(ROOT, "dv", "*", "tests.tsv"))
    for table in sorted(tables):
        bench = os.path.basename(os.path.dirname(table))
        with open(table) as handle:
            for number, line in enumerate(handle, 1):
                if not line.strip() or line.startswith("#"):
                    continue
                fields = [field.strip() for field in line.rstrip("\n").split("\t")]
                where = f"{os.path.relpath(table, ROOT)}:{number}"
                if len(fields) != 6:
                    raise SystemExit(f"{where}: expected 6 tab-separated columns, got {len(fields)}")
                tests.append(Test(bench, fields, where))
    names = [test.name for test in tests]
    for name in names:
        if names.count(name) > 1:
            raise SystemExit(f"test {name} is registered twice")
    return tests


def build_arguments(test):
    """Verilator arguments for the sources column and the bench's build.args"""
    arguments = []
    for source in test.sources:
        path = os.path.join(ROOT, source)
        if source.endswith(".f"):
            arguments += flist.expand(path)
        elif os.path.isfile(path):
            arguments.append(path)
        else:
            raise SystemExit(f"{test.name}: missing source {source}")
    extra = os.path.join(ROOT, "dv", "tb", test.bench, "build.args")
    if os.path.isfile(extra):
        with open(extra) as handle:
            for line in handle:
                for token in line.split("#")[0].replace("{root}", ROOT).split():
                    if token.endswith(C_SOURCES) and not os.path.isabs(token):
                        token = os.path.join(ROOT, token)
                    arguments.append(token)
    return arguments


def build(test, build_jobs):
    os.makedirs(test.build_dir, exist_ok=True)
    log = os.path.join(test.build_dir, "build.log")
    command = ["verilator"] + VERILATOR_FLAGS + ["-j", str(build_jobs), "--top-module", test.top,
                                                 "-Mdir", test.build_dir, "-o", "sim"]
    command += build_arguments(test) + sorted(glob.glob(os.path.join(ROOT, "rtl", "lint", "*.vlt")))
    # Share compiled objects between builds and tree copies when ccache is present
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_BASEDIR"] = ROOT
        environment.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        code = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT,
                               stdin=subprocess.DEVNULL, env=environment)
    print(f"build {os.path.relpath(test.build_dir, ROOT)}: "
          f"{'ok' if code == 0 else 'FAILED'} ({time.time() - start:.0f} s)", flush=True)
    if code != 0:
        print(tail(log), flush=True)
    return code == 0


def tail(path, lines=30):
    with open(path, errors="replace") as handle:
        return "".join(handle.readlines()[-lines:])


def run(test, timeout):
    if os.path.isdir(test.run_dir):
        shutil.rmtree(test.run_dir)
    os.makedirs(test.run_dir)
    log = os.path.join(test.run_dir, "sim.log")
    if test.command:
        command = test.command.replace("{root}", ROOT)
        where = ROOT
    else:
        command = [os.path.join(test.build_dir, "sim")] + RUN_FLAGS
        command += [f"+max_cycles={test.cycles}"] + test.plusargs
        where = test.run_dir
    start = time.time()
    with open(log, "w") as handle:
        handle.write((command if test.command else " ".join(command)) + "\n")
        handle.flush()
        try:
            code = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT,
                                   cwd=where, stdin=subprocess.DEVNULL, timeout=timeout,
                                   shell=bool(test.command))
        except subprocess.TimeoutExpired:
            code = None
    test.seconds = time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code is None:
        test.result = "TIMEOUT"
    elif code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text and "%Error" not in text:
        test.result = "PASS"
    elif code == 0 and test.command and text.rstrip().endswith("PASS"):
        test.result = "PASS"
    else:
        test.result = "FAIL"
    return test


def build_plan(builds, cpus, build_jobs):
    """Concurrent builds and the compile jobs of each, so the compiles fill the cores"""
    if build_jobs > 0:
        return max(1, cpus // build_jobs), build_jobs
    workers = max(1, min(len(builds), cpus // 2))
    return workers, max(2, cpus // workers)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="test names or glob patterns")
    parser.add_argument("--jobs", type=int, default=CPUS)
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of each build, 0 to share the cores between builds")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("SNP_TEST_TIMEOUT", 900)))
    parser.add_argument("--results", default=os.path.join(ROOT, "build", "test_results.tsv"))
    options = parser.parse_args()

    if shutil.which("verilator") is None:
        raise SystemExit("verilator not found")
    tests = load_tests()
    if options.patterns:
        tests = [t for t in tests if any(fnmatch.fnmatch(t.name, p) for p in options.patterns)]
    if not tests:
        print("no registered test matches")
        print("0 passed, 0 failed")
        return 1
    print(f"{len(tests)} tests from {len({t.bench for t in tests})} testbench folders", flush=True)

    # Group the tests of one testbench on one build
    builds = {}
    commands = []
    for test in tests:
        if test.command:
            commands.append(test)
        else:
            builds.setdefault(test.build_dir, []).append(test)
    for build_dir, group in builds.items():
        if len({(t.top, tuple(t.sources)) for t in group}) > 1:
            raise SystemExit(f"tests {', '.join(t.name for t in group)} share {build_dir} "
                             "but differ in top or sources")
    workers, compile_jobs = build_plan(builds, CPUS, options.build_jobs)
    print(f"building {len(builds)} testbenches, {workers} at a time with {compile_jobs} "
          f"compile jobs each, on {CPUS} cores", flush=True)

    # Build testbenches side by side and run each one's tests as soon as it is built
    start = time.time()
    done = 0
    build_seconds = {}
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs))
    runs = [run_pool.submit(run, test, options.timeout) for test in commands]

    def build_group(group):
        began = time.time()
        try:
            built = build(group[0], compile_jobs)
        except SystemExit as error:
            print(f"build {os.path.relpath(group[0].build_dir, ROOT)}: FAILED ({error})", flush=True)
            built = False
        build_seconds[group[0].build_dir] = time.time() - began
        return group, built

    def report(test):
        nonlocal done
        done += 1
        print(f"[{done}/{len(tests)}] {test.result:7} {test.name} ({test.seconds:.1f} s)", flush=True)
        log = os.path.join(test.run_dir, "sim.log")
        if test.result != "PASS" and os.path.isfile(log):
            print(tail(log), flush=True)

    build_wall = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as build_pool:
        pending = {build_pool.submit(build_group, group) for group in builds.values()}
        running = set(runs)
        while pending or running:
            finished, _ = concurrent.futures.wait(pending | running,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                if future in pending:
                    pending.discard(future)
                    group, built = future.result()
                    for test in group:
                        if built:
                            running.add(run_pool.submit(run, test, options.timeout))
                        else:
                            test.result = "BUILD-ERROR"
                            report(test)
                    if not pending:
                        build_wall = time.time() - start
                else:
                    running.discard(future)
                    report(future.result())
    run_pool.shutdown()
    total_wall = time.time() - start

    # Report where the time went
    longest = max(build_seconds.items(), key=lambda item: item[1], default=(None, 0.0))
    print(f"time: builds {build_wall:.0f} s wall, {sum(build_seconds.values()):.0f} s summed, "
          f"longest {os.path.relpath(longest[0], ROOT) if longest[0] else '-'} {longest[1]:.0f} s; "
          f"runs {sum(t.seconds for t in tests):.0f} s summed; total {total_wall:.0f} s wall",
          flush=True)
    slowest = sorted(tests, key=lambda t: t.seconds, reverse=True)[:5]
    print("time: slowest runs " + ", ".join(f"{t.name} {t.seconds:.0f} s" for t in slowest), flush=True)

    # Summarize
    passed = failed = 0
    known = []
    os.makedirs(os.path.dirname(options.results), exist_ok=True)
    with open(options.results, "w") as handle:
        for test in tests:
            handle.write(f"{test.name}\t{test.result}\t{test.seconds:.1f}\n")
            if test.status == "known-fail":
                known.append(test)
            elif test.result == "PASS":
                passed += 1
            else:
                failed += 1
                print(f"failed: {test.name} ({test.result})")
    for test in known:
        label = "XPASS" if test.result == "PASS" else "XFAIL"
        print(f"{label}: {test.name} (registered as a known failure, {test.result})")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed + len(known) > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
