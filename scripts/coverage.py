#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the registered tests"""
import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys
import time

import flist
import run_tests

ROOT = run_tests.ROOT
OUT = os.path.join(ROOT, "build", "coverage")
COVER_POINTS = os.path.join(ROOT, "dv", "coverage", "snp_cover.sv")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions")
TOP_SOURCE = os.path.join(ROOT, "rtl", "snp_top.v")
TARGET = 90.0
PARTS = ("units", "top")
SEPARATOR = re.compile("\x01([^\x02]*)\x02([^\x01']*)")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")


def parse(path):
    """Records of a coverage file as (fields, count) pairs"""
    records = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise SystemExit(f"{path}: unparsed line {line.strip()!r}")
            records.append((dict(SEPARATOR.findall(match.group(1))), int(match.group(2))))
    return records


def write(path, records):
    with open(path, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in records:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{key}' {count}\n")


def source_path(fields):
    return os.path.relpath(os.path.realpath(fields["f"]), ROOT)


def unit_of(path):
    parts = path.split(os.sep)
    if parts[0] != "rtl" or not path.endswith(".v"):
        return None
    return parts[1] if len(parts) > 2 else os.path.splitext(parts[1])[0]


def lines_of(fields):
    """Source lines of a point, from its span list such as 12-14,20"""
    numbers = set()
    for span in fields.get("S", fields["l"]).split(","):
        first, _, last = span.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def load_exclusions():
    exclusions = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", line.rstrip())
            if not match:
                raise SystemExit(f"{EXCLUSIONS}:{number}: expected 'file:first[-last] reason'")
            first = int(match.group(2))
            exclusions.append({"path": match.group(1), "first": first,
                               "last": int(match.group(3) or first),
                               "reason": match.group(4), "points": 0})
    return exclusions


def summary(path):
    """Line and branch figures of one coverage file from verilator_coverage"""
    text = subprocess.run(["verilator_coverage", "--report", "summary", path],
                          capture_output=True, text=True, check=True).stdout
    figures = {}
    for line in text.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    if set(figures) != {"line", "branch"}:
        raise SystemExit(f"{path}: summary without line and branch figures:\n{text}")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def ranges(numbers):
    numbers = sorted(set(numbers))
    spans = []
    for number in numbers:
        if spans and number <= spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def prepare(tests, jobs):
    """Move every Verilator test into build/coverage and add the coverage flags"""
    run_tests.VERILATOR_FLAGS += ["--coverage-line", "--coverage-user"]
    run_tests.RUN_FLAGS += ["+verilator+coverage+file+coverage.dat"]
    for test in tests:
        variant = os.path.basename(test.build_dir)
        test.build_dir = os.path.join(OUT, test.bench, variant)
        test.run_dir = os.path.join(OUT, test.bench, test.name)
        arguments = run_tests.build_arguments(test)
        if TOP_SOURCE in arguments:
            test.sources.append(os.path.relpath(COVER_POINTS, ROOT))

    # Build up to two testbenches at a time, sharing the jobs between them
    groups = {}
    for test in tests:
        groups.setdefault(test.build_dir, []).append(test)
    workers = min(2, len(groups))
    build_jobs = max(1, jobs // workers)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        built = dict(zip(groups, pool.map(lambda g: run_tests.build(g[0], build_jobs),
                                          groups.values())))
    for build_dir, group in groups.items():
        for test in group:
            if not built[build_dir]:
                test.result = "BUILD-ERROR"
    return [t for t in tests if t.result is None]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*",
                        help="run only these tests again and keep the data of the others")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--part", choices=PARTS,
                        help="run the unit or the top-level tests again and keep the data of the rest")
    parser.add_argument("--all", action="store_true",
                        help="run the known failures and the long tests as well")
    parser.add_argument("--report-only", action="store_true",
                        help="report on the data of the last run")
    options = parser.parse_args()
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            raise SystemExit(f"coverage: {tool} not found")
    start = time.time()
    failures = []

    # Take every must-pass test with a Verilator top that is not long
    tests = [t for t in run_tests.load_tests() if not t.command]
    left = [] if options.all else [t for t in tests if t.status != "must-pass" or t.long]
    tests = [t for t in tests if t not in left]
    print(f"coverage: {len(tests)} Verilator tests, {len(left)} known failures and long tests "
          f"left out", flush=True)
    os.makedirs(OUT, exist_ok=True)
    results = os.path.join(OUT, "results.tsv")
    last = {}
    if os.path.isfile(results):
        with open(results) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) == 3:
                    last[fields[0]] = (fields[1], float(fields[2]))
    for test in tests:
        test.run_dir = os.path.join(OUT, test.bench, test.name)
    if options.report_only:
        chosen = []
    elif options.patterns or options.part:
        chosen = [t for t in tests if (not options.patterns
                                       or any(fnmatch.fnmatch(t.name, p) for p in options.patterns))
                  and (not options.part or (t.bench == "top") == (options.part == "top"))]
        if not chosen:
            raise SystemExit("coverage: no test matches")
    else:
        chosen = tests
    for test in tests:
        if test not in chosen:
            test.result, test.seconds = last.get(test.name, ("NOT-RUN", 0.0))
    if chosen:
        print(f"coverage: running {len(chosen)} tests", flush=True)
        runnable = prepare(chosen, options.jobs)

        # Start the longest runs first
        run_tests.estimate_times(runnable, run_tests.read_times(
            [os.path.join(ROOT, "build", name) for name in ("test_results.tsv", "test_times.tsv")]))
        runnable.sort(key=lambda t: t.estimate, reverse=True)

        # Write the results after every run, so an interrupted run keeps what it measured
        for test in runnable:
            test.result, test.seconds = "NOT-RUN", 0.0
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            futures = [pool.submit(run_tests.run, test, 1800) for test in runnable]
            for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
                test = future.result()
                print(f"[{done}/{len(runnable)}] {test.result:7} {test.name} "
                      f"({test.seconds:.1f} s)", flush=True)
                with open(results, "w") as handle:
                    for entry in tests:
                        handle.write(f"{entry.name}\t{entry.result}\t{entry.seconds:.1f}\n")

    # Keep passing runs and drop the hierarchy, so every testbench adds to one point
    print("\nTests")
    inputs = []
    for test in tests:
        data = os.path.join(test.run_dir, "coverage.dat")
        if test.result != "PASS":
            print(f"  {test.name}: {test.result} ({test.status}), data left out")
            if test.status == "must-pass":
                failures.append(f"test {test.name} {test.result}")
            continue
        if not os.path.isfile(data):
            failures.append(f"test {test.name} wrote no coverage data")
            print(f"  {test.name}: no coverage data")
            continue
        records = [({k: v for k, v in fields.items() if k not in ("h", "page")}, count)
                   for fields, count in parse(data)]
        flat = os.path.join(test.run_dir, "coverage.flat.dat")
        write(flat, records)
        inputs.append(flat)
    print(f"  {len(inputs)} of {len(tests)} runs merged")
    if any(t.result == "NOT-RUN" for t in tests):
        print("  run make coverage-units and make coverage-top to measure every test")

    # Data older than the RTL or the cover points does not describe them
    sources = [COVER_POINTS] + glob.glob(os.path.join(ROOT, "rtl", "**", "*.v*"), recursive=True)
    newest = max(os.path.getmtime(path) for path in sources)
    stale = [path for path in inputs
             if os.path.getmtime(os.path.join(os.path.dirname(path), "coverage.dat")) < newest]
    if stale:
        failures.append(f"{len(stale)} runs older than the newest RTL or cover point source")
    if not inputs:
        raise SystemExit("coverage: FAILED, no coverage data")
    merged = os.path.join(OUT, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    records = parse(merged)

    # Apply exclusions to RTL records
    exclusions = load_exclusions()
    units = {}
    for fields, count in records:
        path = source_path(fields)
        unit = unit_of(path)
        if unit is None or fields.get("t") not in ("line", "branch"):
            continue
        numbers = lines_of(fields)
        rule = next((e for e in exclusions if e["path"] == path
                     and any(e["first"] <= n <= e["last"] for n in numbers)), None)
        if rule:
            rule["points"] += 1
            continue
        units.setdefault(unit, []).append((fields, count))
    print("\nExclusions")
    for rule in exclusions:
        print(f"  {rule['path']}:{rule['first']}-{rule['last']} "
              f"({rule['points']} points) {rule['reason']}")
        if rule["points"] == 0:
            failures.append(f"exclusion {rule['path']}:{rule['first']} matches no point")
    if not exclusions:
        print("  none")

    # Every shipped RTL file must be compiled, and a file without points is named
    compiled = set()
    for listing in glob.glob(os.path.join(OUT, "*", "*", "*__ver.d")):
        with open(listing) as handle:
            compiled.update(os.path.realpath(p) for p in handle.read().split())
    with_points = {source_path(f) for f, _ in records}
    print("\nFiles without coverage points")
    for path in flist.expand(os.path.join(ROOT, "rtl", "snp_top.f")):
        name = os.path.relpath(path, ROOT)
        if not path.endswith(".v") or name in with_points:
            continue
        print(f"  {name}: " + ("structural only" if path in compiled else "never compiled"))
        if path not in compiled:
            failures.append(f"{name} never compiled")

    # Report each unit and the whole RTL through verilator_coverage
    print("\nLine and branch coverage")
    print(f"  {'Unit':12} {'Lines':>18} {'Branches':>18}")
    table = []
    for unit in sorted(units) + ["RTL"]:
        chosen = [r for u in units for r in units[u]] if unit == "RTL" else units[unit]
        path = os.path.join(OUT, f"{unit}.dat")
        write(path, chosen)
        figures = summary(path)
        table.append((unit, figures))
        cells = [f"{percent(*figures[k]):5.1f} % ({figures[k][0]}/{figures[k][1]})"
                 for k in ("line", "branch")]
        print(f"  {unit:12} {cells[0]:>18} {cells[1]:>18}")
    for kind in ("line", "branch"):
        if percent(*table[-1][1][kind]) < TARGET:
            failures.append(f"RTL {kind} coverage below {TARGET:.0f} %")

    # Check every labelled cover point of the checker
    with open(COVER_POINTS) as handle:
        labels = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", handle.read(), re.M)
    counts = {}
    for fields, count in records:
        if fields.get("t") == "user" and source_path(fields) == os.path.relpath(COVER_POINTS, ROOT):
            counts[fields["o"]] = counts.get(fields["o"], 0) + count
    print("\nCover points")
    if not labels:
        failures.append("no cover points in " + os.path.relpath(COVER_POINTS, ROOT))
    for label in labels:
        hits = counts.get(label, 0)
        print(f"  {label:32} {hits:>10}")
        if hits == 0:
            failures.append(f"cover point {label} never hit")

    # List uncovered points by file
    print("\nUncovered lines")
    with open(os.path.join(OUT, "uncovered.txt"), "w") as handle:
        files = {}
        for unit in sorted(units):
            for fields, count in units[unit]:
                if count == 0:
                    files.setdefault(source_path(fields), set()).update(lines_of(fields))
        for path in sorted(files):
            line = f"  {path}: {ranges(files[path])}"
            print(line)
            handle.write(line.strip() + "\n")
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(OUT, "annotated"), merged],
                   stdout=subprocess.DEVNULL, check=True)

    print(f"\ncoverage: {time.time() - start:.0f} s, details in {os.path.relpath(OUT, ROOT)}")
    for failure in failures:
        print(f"failed: {failure}")
    print("coverage: " + ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
