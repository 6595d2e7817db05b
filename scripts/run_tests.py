#!/usr/bin/env python3
"""Registered test runner"""
import argparse
import concurrent.futures
import fnmatch
import glob
import heapq
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

import flist

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SEED = 12345
# Keep every generated file a compile unit of its own. Verilator otherwise groups
# them by the build jobs, and a group that holds a long testbench coroutine is
# compiled at -O0 with the scheduler beside it, which runs a top test three times
# slower.
VERILATOR_FLAGS = [
    "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-O2",
    "--output-split-cfuncs", "2000", "--output-groups", "0",
    "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
]
RUN_FLAGS = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
STATUSES = ("must-pass", "known-fail")
TIERS = ("long",)
CPUS = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 2
C_SOURCES = (".c", ".cc", ".cpp")
COVERAGE_DIR = os.path.join(ROOT, "build", "coverage")
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_FILE = "coverage.dat"

# A testbench coroutine longer than this is compiled without optimization, because gcc
# needs about 15 minutes of CPU time to optimize one of 150,000 lines, which saves the
# tests of that testbench only seconds
COROUTINE = re.compile(r"^VlCoroutine \w+\(.*\) \{$")
COROUTINE_LINES = 50000

# Cover point files and the RTL file whose builds compile each
COVER_POINTS = {
    os.path.join(ROOT, "dv", "coverage", "snp_cover.sv"): os.path.join(ROOT, "rtl", "snp_top.v"),
    os.path.join(ROOT, "dv", "coverage", "snp_cover_sss.sv"):
        os.path.join(ROOT, "rtl", "snp_sss", "snp_sss_ctl.v"),
}


class Test:
    def __init__(self, bench, fields, where):
        self.bench = bench
        self.name, self.top, sources, plusargs, cycles, status = fields
        # A status may carry the tier, as in known-fail,long
        self.status, *tiers = status.split(",")
        self.long = "long" in tiers
        # A test whose top is "cmd" runs the sources column as a shell command
        self.command = sources if self.top == "cmd" else None
        self.sources = sources.split()
        self.plusargs = [] if plusargs == "-" else plusargs.replace("{root}", ROOT).split()
        if not cycles.isdigit() or self.status not in STATUSES or not self.sources \
                or any(tier not in TIERS for tier in tiers):
            raise SystemExit(f"{where}: bad cycle limit, status, tier or sources")
        self.cycles = int(cycles)
        variant = "+".join(os.path.splitext(os.path.basename(s))[0] for s in self.sources)
        self.build_dir = os.path.join(ROOT, "build", bench, f"{self.top}-{variant}")
        self.run_dir = os.path.join(ROOT, "build", bench, self.name)
        self.result = None
        self.seconds = 0.0
        self.cpu = 0.0
        self.estimate = 0.0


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


def enable_coverage(tests):
    """Build and run every Verilator test with line, branch and cover-point coverage

    The builds and runs go to build/coverage, so a plain make test keeps its own builds.
    """
    VERILATOR_FLAGS.extend(COVERAGE_FLAGS)
    RUN_FLAGS.append(f"+verilator+coverage+file+{COVERAGE_FILE}")
    for test in tests:
        if test.command:
            continue
        variant = os.path.basename(test.build_dir)
        test.build_dir = os.path.join(COVERAGE_DIR, test.bench, variant)
        test.run_dir = os.path.join(COVERAGE_DIR, test.bench, test.name)
        arguments = build_arguments(test)
        for points, rtl in COVER_POINTS.items():
            if rtl in arguments:
                test.sources.append(os.path.relpath(points, ROOT))


def relative(arguments):
    """Verilog sources, include folders and control files named from the tree

    The generated C++ names the sources in its assertion messages and coverage points, so
    relative names keep it the same in every copy of the tree, and ccache serves the copies
    of make mutants with the objects of the test stage.
    """
    prefix = ROOT + os.sep
    out = []
    for argument in arguments:
        if argument.startswith("+incdir+" + prefix):
            argument = "+incdir+" + os.path.relpath(argument[len("+incdir+"):], ROOT)
        elif argument.startswith(prefix) and not argument.endswith(C_SOURCES):
            argument = os.path.relpath(argument, ROOT)
        out.append(argument)
    return out


def coroutine_files(build_dir):
    """Generated fast-path files that hold a long testbench coroutine"""
    found = []
    for path in sorted(glob.glob(os.path.join(build_dir, "V*.cpp"))):
        if path.endswith("__Slow.cpp"):
            continue
        start = None
        longest = 0
        with open(path, errors="replace") as handle:
            for number, line in enumerate(handle):
                if start is None:
                    if COROUTINE.match(line):
                        start = number
                elif line.startswith("}"):
                    longest = max(longest, number - start)
                    start = None
        if longest > COROUTINE_LINES:
            found.append(os.path.basename(path))

    # Name the group file where Verilator concatenated such a file with others
    groups = {}
    for path in glob.glob(os.path.join(build_dir, "V*_vm_classes_*.cpp")):
        if "_Slow_" not in os.path.basename(path):
            with open(path, errors="replace") as handle:
                for line in handle:
                    match = re.match(r'#include "(\S+\.cpp)"', line)
                    if match:
                        groups[match.group(1)] = os.path.basename(path)
    return sorted({groups.get(name, name) for name in found})


def wait_usage(process, timeout=None):
    """Exit code and CPU seconds of a process with its waited children, None on a time-out

    A time-out kills the process group, so the process must lead a session of its own.
    """
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


def call(command, **arguments):
    """Exit code and CPU seconds of a command"""
    return wait_usage(subprocess.Popen(command, **arguments))


def build(test, build_jobs):
    os.makedirs(test.build_dir, exist_ok=True)
    log = os.path.join(test.build_dir, "build.log")
    arguments = build_arguments(test) + sorted(glob.glob(os.path.join(ROOT, "rtl", "lint", "*.vlt")))
    arguments = relative(arguments)
    verilate = ["verilator"] + VERILATOR_FLAGS + ["-j", str(build_jobs), "--top-module", test.top,
                                                  "-Mdir", test.build_dir, "-o", "sim"] + arguments
    compile_jobs = build_jobs if build_jobs > 0 else CPUS
    # Compile the model at -O2, which runs the top-level tests about a fifth faster than
    # the -Os that Verilator picks, for a few percent more build time
    make = ["make", "-C", test.build_dir, "-f", f"V{test.top}.mk", "-j", str(compile_jobs),
            "OPT_FAST=-O2", "OPT_GLOBAL=-O2"]

    # Share compiled objects between builds and tree copies when ccache is present. The
    # sloppiness lets ccache take the precompiled header of the generated code.
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_BASEDIR"] = ROOT
        environment.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
        environment.setdefault("CCACHE_SLOPPINESS",
                               "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(verilate) + "\n")
        handle.flush()
        code, cpu = call(verilate, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT,
                         stdin=subprocess.DEVNULL, env=environment)
        if code == 0:
            # Compile the long testbench coroutines at -O0, from the header itself since the
            # precompiled one is built at the optimization of the other files. The rules are
            # private, so the precompiled header never inherits them as a prerequisite.
            coroutines = coroutine_files(test.build_dir)
            if coroutines:
                with open(os.path.join(test.build_dir, "coroutines.mk"), "w") as rules:
                    for name in coroutines:
                        target = name[:-len(".cpp")] + ".o"
                        rules.write(f"{target}: private CPPFLAGS += -O0\n"
                                    f"{target}: private VK_PCH_I_FAST =\n")
                make += ["-f", "coroutines.mk"]
                handle.write(f"compiled at -O0: {' '.join(coroutines)}\n")
            handle.write(" ".join(make) + "\n")
            handle.flush()
            code, compile_cpu = call(make, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT,
                                     stdin=subprocess.DEVNULL, env=environment)
            cpu += compile_cpu
    print(f"build {os.path.relpath(test.build_dir, ROOT)}: "
          f"{'ok' if code == 0 else 'FAILED'} ({time.time() - start:.0f} s, {cpu:.0f} s CPU)",
          flush=True)
    if code != 0:
        print(tail(log), flush=True)
    return code == 0, cpu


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
        # Run in a session of its own, so a time-out also ends what the test started
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, cwd=where,
                                   stdin=subprocess.DEVNULL, shell=bool(test.command),
                                   start_new_session=True)
        code, test.cpu = wait_usage(process, timeout)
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


def read_times(paths):
    """Run time of each test from earlier result files, the later file winning

    The CPU seconds of the fourth column are taken where a file has them, because the wall
    time of a run on a shared host says more about the host than about the test.
    """
    times = {}
    for path in paths:
        if not os.path.isfile(path):
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 3 and fields[1] in ("PASS", "FAIL", "TIMEOUT", "-"):
                    try:
                        times[fields[0]] = float(fields[3] if len(fields) > 3 else fields[2])
                    except ValueError:
                        continue
    return times


def estimate_times(tests, times):
    """Expected run time of each test, from its last run or else from its cycle limit

    A test never run is given the seconds per watchdog cycle of the tests of its bench that
    have a time, so that a new long test is still started early.
    """
    rates = {}
    for bench in {t.bench for t in tests}:
        known = [t for t in tests if t.bench == bench and t.name in times and t.cycles > 0]
        cycles = sum(t.cycles for t in known)
        if cycles:
            rates[bench] = sum(times[t.name] for t in known) / cycles
    fallback = max(rates.values(), default=1e-4)
    for test in tests:
        if test.name in times:
            test.estimate = times[test.name]
        else:
            test.estimate = test.cycles * rates.get(test.bench, fallback)
    return sum(1 for t in tests if t.name in times)


def write_times(path, tests):
    """Merge this run's times into the times of earlier runs"""
    times = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 3:
                    times[fields[0]] = fields[2:4] + [fields[2]] * (4 - len(fields))
    for test in tests:
        if test.result in ("PASS", "FAIL"):
            times[test.name] = [f"{test.seconds:.1f}", f"{test.cpu:.1f}"]
        elif test.result == "TIMEOUT":
            # A time-out gives only a lower bound of the run time
            earlier = float(times.get(test.name, ["0"])[0])
            times[test.name] = [f"{max(test.seconds, earlier):.1f}"] * 2
    with open(path, "w") as handle:
        for name in sorted(times):
            handle.write(f"{name}\t-\t" + "\t".join(times[name]) + "\n")


def write_coverage_results(tests):
    """Merge this run's results into the coverage results, which make coverage reads"""
    path = os.path.join(COVERAGE_DIR, "results.tsv")
    results = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) == 3:
                    results[fields[0]] = fields
    for test in tests:
        results[test.name] = [test.name, test.result, f"{test.seconds:.1f}"]
    os.makedirs(COVERAGE_DIR, exist_ok=True)
    with open(path, "w") as handle:
        for name in sorted(results):
            handle.write("\t".join(results[name]) + "\n")


def select(tests, patterns, tier):
    """Tests matching the patterns in the tier asked for, and the long tests left out

    A long test is left out of the default tier unless a pattern names it exactly.
    """
    if patterns:
        tests = [t for t in tests if any(fnmatch.fnmatch(t.name, p) for p in patterns)]
    if tier == "all":
        return tests, []
    if tier == "long":
        return [t for t in tests if t.long], []
    chosen = [t for t in tests if not t.long or t.name in patterns]
    return chosen, [t for t in tests if t not in chosen]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="test names or glob patterns")
    parser.add_argument("--jobs", type=int, default=CPUS)
    parser.add_argument("--cores", type=int, default=CPUS,
                        help="cores that the builds may share, all of the machine's by default")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of each build, 0 to share the cores between builds")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("SNP_TEST_TIMEOUT", 900)))
    parser.add_argument("--long", dest="tier", action="store_const", const="long", default="short",
                        help="run only the tests registered as long")
    parser.add_argument("--all", dest="tier", action="store_const", const="all",
                        help="run the long tests as well")
    parser.add_argument("--long-timeout", type=int,
                        default=int(os.environ.get("SNP_LONG_TEST_TIMEOUT", 3600)),
                        help="time-out of each long test in seconds")
    parser.add_argument("--results", default=os.path.join(ROOT, "build", "test_results.tsv"))
    parser.add_argument("--stop-on-failure", action="store_true",
                        help="start no further test once one fails, as make mutants wants")
    parser.add_argument("--coverage", action="store_true",
                        default=os.environ.get("COVERAGE", "") not in ("", "0"),
                        help="collect coverage into build/coverage for make coverage")
    options = parser.parse_args()

    if shutil.which("verilator") is None:
        raise SystemExit("verilator not found")
    tests, skipped = select(load_tests(), options.patterns, options.tier)
    if skipped:
        print(f"skipped {len(skipped)} long test{'s' if len(skipped) > 1 else ''} "
              f"(make test-long): {', '.join(t.name for t in skipped)}", flush=True)
    if not tests:
        print("no registered test matches")
        print("0 passed, 0 failed")
        return 1
    print(f"{len(tests)} tests from {len({t.bench for t in tests})} testbench folders", flush=True)
    if options.coverage:
        enable_coverage(tests)
        print(f"coverage: on, builds and data in {os.path.relpath(COVERAGE_DIR, ROOT)}", flush=True)

    # Order the runs longest first from the times of earlier runs
    times_path = os.path.join(ROOT, "build", "test_times.tsv")
    known = estimate_times(tests, read_times([options.results, times_path]))
    print(f"order: longest first, {known} of {len(tests)} tests timed by an earlier run",
          flush=True)

    def timeout(test):
        return options.long_timeout if test.long else options.timeout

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
    workers, compile_jobs = build_plan(builds, options.cores, options.build_jobs)
    print(f"building {len(builds)} testbenches, {workers} at a time with {compile_jobs} "
          f"compile jobs each, on {options.cores} cores", flush=True)

    # Start the build of the longest test first
    groups = sorted(builds.values(), key=lambda g: (max(t.estimate for t in g),
                                                    sum(t.estimate for t in g)), reverse=True)

    # Build testbenches side by side and run each one's tests as soon as it is built
    start = time.time()
    done = 0
    build_seconds = {}
    build_cpu = {}
    ready = []
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs))

    def make_ready(test):
        heapq.heappush(ready, (-test.estimate, test.name, test))

    for test in commands:
        make_ready(test)

    def build_group(group):
        began = time.time()
        try:
            built, cpu = build(group[0], compile_jobs)
        except SystemExit as error:
            print(f"build {os.path.relpath(group[0].build_dir, ROOT)}: FAILED ({error})", flush=True)
            built, cpu = False, 0.0
        build_seconds[group[0].build_dir] = time.time() - began
        build_cpu[group[0].build_dir] = cpu
        return group, built

    def report(test):
        nonlocal done
        done += 1
        print(f"[{done}/{len(tests)}] {test.result:7} {test.name} ({test.seconds:.1f} s, "
              f"{test.cpu:.1f} s CPU)", flush=True)
        log = os.path.join(test.run_dir, "sim.log")
        if test.result != "PASS" and os.path.isfile(log):
            print(tail(log), flush=True)

    build_wall = 0.0
    stopped = False
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as build_pool:
        pending = {build_pool.submit(build_group, group) for group in groups}
        running = set()
        while pending or running or ready:
            # Fill the free run slots with the longest ready tests
            while ready and not stopped and len(running) < max(1, options.jobs):
                test = heapq.heappop(ready)[2]
                running.add(run_pool.submit(run, test, timeout(test)))
            # Drop what has not started once a test has failed
            if stopped:
                ready.clear()
                pending = {future for future in pending if not future.cancel()}
                if not pending and not running:
                    break
            finished, _ = concurrent.futures.wait(pending | running,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                if future in pending:
                    pending.discard(future)
                    group, built = future.result()
                    for test in group:
                        if built:
                            make_ready(test)
                        else:
                            test.result = "BUILD-ERROR"
                            report(test)
                    if not pending:
                        build_wall = time.time() - start
                else:
                    running.discard(future)
                    test = future.result()
                    report(test)
                    stopped = stopped or (options.stop_on_failure and test.result == "FAIL")
    run_pool.shutdown()
    not_run = [test for test in tests if test.result is None]
    for test in not_run:
        test.result = "NOT-RUN"
    if not_run:
        print(f"stopped at the first failure, {len(not_run)} tests not run", flush=True)
    total_wall = time.time() - start

    # Report where the time went
    longest = max(build_seconds.items(), key=lambda item: item[1], default=(None, 0.0))
    print(f"time: builds {build_wall:.0f} s wall, {sum(build_seconds.values()):.0f} s summed, "
          f"{sum(build_cpu.values()):.0f} s CPU, longest "
          f"{os.path.relpath(longest[0], ROOT) if longest[0] else '-'} {longest[1]:.0f} s; "
          f"runs {sum(t.seconds for t in tests):.0f} s summed, {sum(t.cpu for t in tests):.0f} s CPU; "
          f"total {total_wall:.0f} s wall", flush=True)
    slowest = sorted(tests, key=lambda t: t.cpu, reverse=True)[:5]
    print("time: most CPU " + ", ".join(f"{t.name} {t.cpu:.0f} s" for t in slowest), flush=True)

    # Summarize
    passed = failed = 0
    known = []
    for path in (options.results, times_path):
        os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    write_times(times_path, tests)
    with open(options.results, "w") as handle:
        for test in tests:
            handle.write(f"{test.name}\t{test.result}\t{test.seconds:.1f}\t{test.cpu:.1f}\n")
            if test.status == "known-fail":
                known.append(test)
            elif test.result == "PASS":
                passed += 1
            else:
                failed += 1
                print(f"failed: {test.name} ({test.result})")
    if options.coverage:
        write_coverage_results(tests)
    for test in known:
        label = "XPASS" if test.result == "PASS" else "XFAIL"
        print(f"{label}: {test.name} (registered as a known failure, {test.result})")
    if skipped:
        print(f"not run: {len(skipped)} long (make test-long)")
    usage = [resource.getrusage(who) for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN)]
    cpu = sum(u.ru_utime + u.ru_stime for u in usage)
    print(f"test: time {time.time() - start:.0f} s, {cpu:.0f} s CPU")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed + len(known) > 0 else 1

if __name__ == "__main__":
    sys.exit(main())
