#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the registered tests"""
import argparse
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
COVER_POINTS = sorted(run_tests.COVER_POINTS)
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions")
KNOWN_MISSES = os.path.join(ROOT, "dv", "coverage", "known_misses")
TARGET = 90.0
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
    """Source of a point from the tree's root, since the builds name their sources from it"""
    return os.path.relpath(os.path.realpath(os.path.join(ROOT, fields["f"])), ROOT)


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
    above = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            # Comment lines right above a range give its reason
            if not line.strip():
                above = []
                continue
            if line.startswith("#"):
                above.append(line[1:].strip())
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?(?:\s+(\S.*))?$", line.rstrip())
            reason = match and (match.group(4) or " ".join(above))
            if not reason:
                raise SystemExit(f"{EXCLUSIONS}:{number}: expected 'file:first[-last] reason' "
                                 "or a reason in the comment lines above")
            first = int(match.group(2))
            exclusions.append({"path": match.group(1), "first": first,
                               "last": int(match.group(3) or first),
                               "reason": reason, "points": 0})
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


def load_known_misses(labels):
    """Cover points that no passing test is expected to reach, each with its reason"""
    misses = {}
    with open(KNOWN_MISSES) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            match = re.match(r"^(\w+)\s+(\S.*)$", line.rstrip())
            if not match or match.group(1) not in labels:
                raise SystemExit(f"{KNOWN_MISSES}:{number}: expected a cover point label "
                                 "of the cover files and its reason")
            misses[match.group(1)] = match.group(2)
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    for tool in ("verilator_coverage",):
        if shutil.which(tool) is None:
            raise SystemExit(f"coverage: {tool} not found")
    start = time.time()
    failures = []

    # Take the results of the last make test COVERAGE=1
    results = os.path.join(OUT, "results.tsv")
    if not os.path.isfile(results):
        raise SystemExit(f"coverage: FAILED, no {os.path.relpath(results, ROOT)}, "
                         "run make test COVERAGE=1 first")
    last = {}
    with open(results) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 3:
                raise SystemExit(f"{results}:{number}: unparsed line {line.strip()!r}")
            last[fields[0]] = (fields[1], float(fields[2]))

    # Every Verilator test outside the long tier, known failures included
    tests = [t for t in run_tests.load_tests() if not t.command and not t.long]
    run_tests.enable_coverage(tests)
    known = [t for t in tests if t.status != "must-pass"]
    print(f"coverage: {len(tests)} Verilator tests outside the long tier, {len(known)} of them "
          "known failures whose data is not merged", flush=True)
    for test in tests:
        test.result, test.seconds = last.get(test.name, ("NOT-RUN", 0.0))

    # Keep passing runs and drop the hierarchy, so every testbench adds to one point
    print("\nTests")
    inputs = []
    for test in tests:
        data = os.path.join(test.run_dir, "coverage.dat")
        if test.status != "must-pass":
            label = "XPASS" if test.result == "PASS" else "XFAIL"
            print(f"  {test.name}: {label} ({test.result}, known failure), data left out")
            continue
        if test.result != "PASS":
            print(f"  {test.name}: {test.result}, data left out")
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
    if any(t.result == "NOT-RUN" and t.status == "must-pass" for t in tests):
        print("  run make test COVERAGE=1 to measure every test")

    # Data older than the RTL or the cover points does not describe them
    sources = COVER_POINTS + glob.glob(os.path.join(ROOT, "rtl", "**", "*.v*"), recursive=True)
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
    everything = []
    for fields, count in records:
        path = source_path(fields)
        unit = unit_of(path)
        if unit is None or fields.get("t") not in ("line", "branch"):
            continue
        everything.append((fields, count))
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
            compiled.update(os.path.realpath(os.path.join(ROOT, p)) for p in handle.read().split())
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
    print(f"  {'Unit':16} {'Lines':>18} {'Branches':>18}")
    table = []
    for unit in sorted(units) + ["RTL", "RTL unexcluded"]:
        if unit == "RTL unexcluded":
            chosen = everything
        elif unit == "RTL":
            chosen = [r for u in units for r in units[u]]
        else:
            chosen = units[unit]
        path = os.path.join(OUT, f"{unit.replace(' ', '_')}.dat")
        write(path, chosen)
        figures = summary(path)
        table.append((unit, figures))
        cells = [f"{percent(*figures[k]):5.1f} % ({figures[k][0]}/{figures[k][1]})"
                 for k in ("line", "branch")]
        print(f"  {unit:16} {cells[0]:>18} {cells[1]:>18}")
    print("  RTL has the exclusions applied, RTL unexcluded counts every point")
    for kind in ("line", "branch"):
        if percent(*table[-2][1][kind]) < TARGET:
            failures.append(f"RTL {kind} coverage below {TARGET:.0f} %")

    # Check every labelled cover point of the cover files
    labels = []
    for points in COVER_POINTS:
        with open(points) as handle:
            found = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", handle.read(), re.M)
        if not found:
            failures.append("no cover points in " + os.path.relpath(points, ROOT))
        labels += found
    misses = load_known_misses(labels)
    names = {os.path.relpath(points, ROOT) for points in COVER_POINTS}
    counts = {}
    for fields, count in records:
        if fields.get("t") == "user" and source_path(fields) in names:
            counts[fields["o"]] = counts.get(fields["o"], 0) + count
    print("\nCover points")
    for label in labels:
        hits = counts.get(label, 0)
        note = ""
        if label in misses:
            note = "  known miss" if hits == 0 else "  known miss now reached, drop it from the list"
        print(f"  {label:32} {hits:>10}{note}")
        if hits == 0 and label not in misses:
            failures.append(f"cover point {label} never hit")
    print(f"  {sum(1 for l in labels if counts.get(l, 0))} of {len(labels)} reached")
    print("\nKnown misses")
    for label, reason in misses.items():
        print(f"  {label}: {reason}")
    if not misses:
        print("  none")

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
                   stdout=subprocess.DEVNULL, check=True, cwd=ROOT)

    print(f"\ncoverage: {time.time() - start:.0f} s, details in {os.path.relpath(OUT, ROOT)}")
    for failure in failures:
        print(f"failed: {failure}")
    print("coverage: " + ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
