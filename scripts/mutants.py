#!/usr/bin/env python3
"""Mutation runs over dv/mutants/mutants.tsv"""
import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

import flist
import run_tests as runner

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
TEST_RESULTS = os.path.join(ROOT, "build", "test_results.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "operator", "kind", "test", "result", "waiver"]
HEADER = "# " + "\t".join(COLUMNS)
SEED = 20261220
MAX_WAIVERS = 2
EQUIV = os.path.join(ROOT, "dv", "formal", "equiv")
CPUS = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 2
CONTROL = re.compile(r"state|valid|ready|count|\w*_en\b|\ben\b|\bif\s*\(|\bcase\s*\(")
DECLARATION = re.compile(r"^(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|"
                         r"parameter|function|endfunction|task|endtask|generate|endgenerate|`|//|\)|\()")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)")
STRUCTURE = re.compile(r"^(end|begin|else|end else|endcase|default)?\s*(begin)?\s*(:\s*\w+)?\s*$")


def replace_first(pattern, replacement):
    def apply(line, region):
        match = re.compile(pattern).search(line, region)
        if not match:
            return None
        text = replacement(match) if callable(replacement) else match.expand(replacement)
        return line[:match.start()] + text + line[match.end():]
    return apply


def invert_condition(line, region):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", line)
    return None if not match else line[:match.start(1)] + "!(" + match.group(1) + ")" + line[match.end(1):]


def constant_by_one(line, region):
    match = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)").search(line, region)
    if match:
        size, base = int(match.group(1)), {"b": 2, "d": 10, "h": 16}[match.group(2)]
        value = (int(match.group(3).replace("_", ""), base) + 1) % (1 << size)
        text = format(value, {"b": "b", "d": "d", "h": "x"}[match.group(2)])
        return line[:match.start(3)] + text + line[match.end(3):]
    match = re.compile(r"(?<![\w'.\[])(\d+)(?![\w'.:])").search(line, region)
    return None if not match else line[:match.start()] + str(int(match.group(1)) + 1) + line[match.end():]


def swap_arms(line, region):
    match = re.compile(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;").search(line, region)
    if not match:
        return None
    return line[:match.start()] + f"? {match.group(2)} : {match.group(1)};" + line[match.end():]


# Faults, tried in this order starting from a position set by the row number
OPERATORS = [
    ("eq-to-ne", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("lt-to-le", replace_first(r"(?<![<])<(?![<=])", "<=")),
    ("add-to-sub", replace_first(r"(?<=\s)\+(?=\s)", "-")),
    ("and-to-or", replace_first(r"&&| & ", lambda m: "||" if m.group(0) == "&&" else " | ")),
    ("invert-condition", invert_condition),
    ("constant-by-one", constant_by_one),
    ("swap-arms", swap_arms),
    ("drop-not", replace_first(r"~|!(?!=)", "")),
    ("ne-to-eq", replace_first(r"!=(?!=)", "==")),
    ("gt-to-ge", replace_first(r"(?<![->])>(?![>=])", ">=")),
    ("sub-to-add", replace_first(r"(?<=\s)-(?=\s)", "+")),
    ("or-to-and", replace_first(r"\|\|| \| ", lambda m: "&&" if m.group(0) == "||" else " & ")),
]


def expression_start(line):
    """Offset after the assignment operator, so a nonblocking <= is never mutated"""
    match = re.match(r"\s*(assign\s+)?[\w\[\]:.+\-*{}, ']+?\s*(<=|=)(?!=)", line)
    if match and not re.match(r"\s*(if|else|case)\b", line):
        return match.end()
    return 0


def read_table():
    if not os.path.isfile(TABLE):
        raise SystemExit(f"missing {os.path.relpath(TABLE, ROOT)}")
    rows = []
    with open(TABLE) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"mutants.tsv:{number}: expected {len(COLUMNS)} columns")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(HEADER + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def locate(row, root=ROOT):
    """Line number of the row's old text, or None when the line is gone"""
    path = os.path.join(root, row["file"])
    if not os.path.isfile(path):
        return None
    with open(path) as handle:
        lines = [line.strip() for line in handle.read().splitlines()]
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    # Follow a line that moved, to the nearest copy of its text
    matches = sorted((abs(index + 1 - number), index + 1) for index, text in enumerate(lines)
                     if text == row["old"])
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        return None
    return matches[0][1]


def replace_line(path, number, text):
    """Put the text on a line of the file, keeping the line's indent"""
    with open(path) as handle:
        lines = handle.read().splitlines(True)
    indent = re.match(r"\s*", lines[number - 1]).group(0)
    lines[number - 1] = indent + text + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)


def mutate_copy(row, destination):
    """Copy the tree without build and .git, and apply the fault to the copy"""
    if os.path.isdir(destination):
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, symlinks=True,
                    ignore=lambda folder, names: [n for n in names if folder == ROOT and n in
                                                  ("build", ".git")] + ["__pycache__"])
    # Find the line again in the copy, since the tree can change while rows run
    number = locate(row, destination)
    if number is None:
        return False
    replace_line(os.path.join(destination, row["file"]), number, row["new"])
    return True


def command_apply(options):
    """Apply one row's fault to a copy of the tree, or of a folder inside it"""
    rows = [row for row in read_table() if row["id"] == options.row]
    if not rows:
        raise SystemExit(f"mutants: no row {options.row}")
    row = rows[0]
    number = locate(row)
    if number is None:
        raise SystemExit(f"mutants: {row['id']} line is gone")
    relative = row["file"]
    if options.prefix:
        if not relative.startswith(options.prefix):
            raise SystemExit(f"mutants: {relative} is not under {options.prefix}")
        relative = relative[len(options.prefix):]
    path = os.path.join(options.tree, relative)
    replace_line(path, number, row["new"])
    print(f"mutants: {row['id']} applied to {path}:{number}")
    return 0


def run_tests(tree, tests, results, jobs, build_jobs, row=False):
    # Build as the coverage test stage does, so ccache serves each copy with its objects
    command = [sys.executable, os.path.join(tree, "scripts", "run_tests.py"), "--jobs", str(jobs),
               "--cores", str(jobs), "--build-jobs", str(build_jobs), "--results", results,
               "--coverage"] + tests
    # A row is killed by its first failing test, so the rest need not run
    if row:
        command.append("--stop-on-failure")
    with open(results + ".log", "w") as handle:
        subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT, cwd=tree,
                        stdin=subprocess.DEVNULL)
    outcome = {}
    if os.path.isfile(results):
        with open(results) as handle:
            for line in handle:
                name, status = line.split("\t")[:2]
                outcome[name] = status
    return outcome


def newest_source():
    """Modification time of the newest file that a test build or run reads"""
    newest = 0.0
    for folder in ("rtl", "dv", "scripts"):
        for base, directories, files in os.walk(os.path.join(ROOT, folder)):
            directories[:] = [d for d in directories if d != "__pycache__"]
            for name in files:
                newest = max(newest, os.path.getmtime(os.path.join(base, name)))
    return newest


def recent_results(tests):
    """Results of a make test run on this very tree, when they cover every test named"""
    if not os.path.isfile(TEST_RESULTS) or os.path.getmtime(TEST_RESULTS) < newest_source():
        return None
    outcome = {}
    with open(TEST_RESULTS) as handle:
        for line in handle:
            name, status = line.split("\t")[:2]
            outcome[name] = status
    return outcome if all(test in outcome for test in tests) else None


def run_row(row, jobs):
    tree = os.path.join(WORK, row["id"])
    if not mutate_copy(row, tree):
        return "line-gone"
    tests = row["test"].split(",")
    outcome = run_tests(tree, tests, os.path.join(tree, "results.tsv"), jobs, jobs, row=True)
    statuses = [outcome.get(test, "MISSING") for test in tests]
    if "FAIL" in statuses:
        return "killed"
    if "BUILD-ERROR" in statuses:
        return "build-error"
    if "TIMEOUT" in statuses:
        return "timeout"
    return "survived" if all(status == "PASS" for status in statuses) else "no-result"


def order(rows):
    """Rows in waves of one row per testbench, longest first within a wave

    The later rows of a testbench then find most of its objects in ccache, because a
    fault changes only the few generated files that hold its line. A row that survived
    before runs every test, so it leads the rows of its testbench.
    """
    tests = {test.name: test for test in runner.load_tests()}
    times = runner.read_times([os.path.join(ROOT, "build", "test_times.tsv"), TEST_RESULTS])
    estimate = {}
    bench = {}
    for row in rows:
        names = row["test"].split(",")
        estimate[row["id"]] = sum(times.get(name, 0.0) for name in names)
        bench[row["id"]] = tuple(sorted({tests[name].build_dir for name in names if name in tests}))
    rank = {}
    for build_dirs in set(bench.values()):
        same = sorted((row for row in rows if bench[row["id"]] == build_dirs),
                      key=lambda row: (row["result"] != "survived", -estimate[row["id"]]))
        rank.update({row["id"]: index for index, row in enumerate(same)})
    return sorted(rows, key=lambda row: (rank[row["id"]], -estimate[row["id"]]))


def command_run(options):
    rows = read_table()
    if not rows:
        print("mutants: table is empty")
        print("0 killed, 0 survived")
        return 0
    waived = [row for row in rows if row["waiver"] not in ("", "-")]
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    os.makedirs(WORK, exist_ok=True)

    # Keep the recorded result of rows left out by name
    if options.rows:
        unknown = set(options.rows) - {row["id"] for row in rows}
        if unknown:
            raise SystemExit(f"mutants: no row {', '.join(sorted(unknown))}")
        print(f"mutants: running {len(options.rows)} rows, the others keep their recorded result")
    chosen = [row for row in rows if not options.rows or row["id"] in options.rows]

    # Run only rows whose tests pass on the unmutated tree
    tests = sorted({test for row in chosen for test in row["test"].split(",")})
    baseline = recent_results(tests)
    if baseline is None:
        print(f"mutants: {len(chosen)} rows, baseline run of {len(tests)} tests", flush=True)
        # Name the file after the process, so runs of other rows can go on at the same time
        results = os.path.join(WORK, f"baseline-{os.getpid()}.tsv")
        baseline = run_tests(ROOT, tests, results, options.cores, 0)
    else:
        print(f"mutants: {len(chosen)} rows, baseline of {len(tests)} tests taken from "
              f"{os.path.relpath(TEST_RESULTS, ROOT)}, newer than every source", flush=True)
    active = []
    for row in chosen:
        statuses = [baseline.get(test, "MISSING") for test in row["test"].split(",")]
        number = locate(row)
        # A row proved equivalent keeps its result while its proof is in place
        if row["result"] == "equivalent":
            proofs = [os.path.join(EQUIV, row["id"].lower() + suffix) for suffix in (".sby", ".eqy")]
            if number is None:
                row["result"] = "line-gone"
            elif not any(os.path.isfile(proof) for proof in proofs):
                row["result"] = "no-proof"
                print(f"mutants: {row['id']} has no proof in {os.path.relpath(EQUIV, ROOT)}")
            continue
        if "MISSING" in statuses:
            row["result"] = "no-such-test"
        elif number is None:
            row["result"] = "line-gone"
        elif any(status != "PASS" for status in statuses):
            row["result"] = "pending"
            print(f"mutants: {row['id']} pending, {row['test']} does not pass yet")
        else:
            active.append(row)

    # Mutate and run, a few rows at a time on two cores each, sharing the object and stimulus
    # caches of the baseline
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    os.environ.setdefault("SNP_STIM_CACHE", os.path.join(ROOT, "build", "stim_cache"))
    workers = max(1, options.cores // 2)
    print(f"mutants: {len(active)} rows to run, {workers} at a time on {options.cores} cores",
          flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_row, row, 2): row for row in order(active)}
        for count, future in enumerate(concurrent.futures.as_completed(futures), 1):
            row = futures[future]
            row["result"] = future.result()
            print(f"[{count}/{len(active)}] {row['id']} {row['result']:11} {row['file']}:"
                  f"{row['line']} {row['operator']} ({row['test']})", flush=True)

    # Write back only the results of the rows run, since another run may have updated others
    results = {row["id"]: row["result"] for row in chosen}
    rows = read_table()
    for row in rows:
        row["result"] = results.get(row["id"], row["result"])
    write_table(rows)

    # Summarize
    counts = {}
    for row in rows:
        counts[row["result"]] = counts.get(row["result"], 0) + 1
    bad = [row for row in rows if row["result"] not in ("killed", "equivalent", "pending")]
    unwaived = [row for row in bad if row["waiver"] in ("", "-")]
    for row in bad:
        note = f"waived: {row['waiver']}" if row in waived else "not waived"
        print(f"mutants: {row['id']} {row['result']} {row['file']}:{row['line']} "
              f"'{row['old']}' -> '{row['new']}', {note}")
    print("mutants: " + ", ".join(f"{value} {key}" for key, value in sorted(counts.items())))
    print(f"{counts.get('killed', 0)} killed, {counts.get('equivalent', 0)} equivalent, "
          f"{len(bad)} survived")
    return 1 if unwaived else 0


def unit_list(unit):
    return os.path.join(ROOT, "rtl", unit, f"{unit}.f")


def reset_branches(lines):
    """Line numbers inside if (!rst_n) branches, whose reset values are often equivalent faults"""
    inside = set()
    depth = 0
    single = False
    for number, line in enumerate(lines, 1):
        text = line.split("//")[0]
        if depth == 0 and not single:
            match = RESET_BRANCH.search(text)
            if not match:
                continue
            rest = text[match.end():]
            if re.match(r"\s*begin\b", rest):
                depth = 1
            elif rest.strip():
                inside.add(number)
            else:
                single = True
            continue
        if single:
            inside.add(number)
            single = False
            continue
        for word in re.findall(r"\b(begin|end)\b", text):
            depth += 1 if word == "begin" else -1
            if depth == 0:
                break
        # The line that closes the branch carries the next condition, which stays drawable
        if depth > 0:
            inside.add(number)
    return inside


def candidates(unit):
    """Mutable lines of the unit's own files: (file, line number, text, kind)"""
    found = []
    folder = os.path.join(ROOT, "rtl", unit) + os.sep
    for path in flist.expand(unit_list(unit)):
        if not path.startswith(folder) or not path.endswith(".v"):
            continue
        relative = os.path.relpath(path, ROOT)
        # Skip code that only synthesis sees
        synthesis_only, guard = False, None
        with open(os.path.join(ROOT, relative)) as handle:
            lines = handle.read().splitlines()
        inside_reset = reset_branches(lines)
        for number, line in enumerate(lines, 1):
            text = line.strip()
            if number in inside_reset:
                continue
            if text.startswith(("`ifdef SYNTHESIS", "`ifndef SYNTHESIS")):
                guard = text.split()[0]
                synthesis_only = guard == "`ifdef"
            elif text.startswith(("`else", "`elsif")) and guard:
                synthesis_only = guard == "`ifndef" and text.startswith("`else")
            elif text.startswith("`endif") and guard:
                synthesis_only, guard = False, None
            if synthesis_only or not text or text.endswith("\\"):
                continue
            if DECLARATION.match(text) or STRUCTURE.match(text):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            found.append((relative, number, text, kind))
    return found


def builds(unit, relative, mutated):
    """Lint the unit with one file replaced by its mutant"""
    top = os.path.splitext(os.path.basename(relative))[0] if unit == "common" else unit
    arguments = flist.expand(unit_list(unit))
    with tempfile.TemporaryDirectory() as folder:
        copy = os.path.join(folder, os.path.basename(relative))
        with open(copy, "w") as handle:
            handle.write(mutated)
        target = os.path.join(ROOT, relative)
        arguments = [copy if argument == target else argument for argument in arguments]
        code = subprocess.call(["verilator", "--lint-only", "-Wno-fatal", "--top-module", top]
                               + arguments, stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL)
    return code == 0


def default_tests(unit, relative):
    for folder in (unit, unit.replace("snp_", "", 1)):
        table = os.path.join(ROOT, "dv", "tb", folder, "tests.tsv")
        if os.path.isfile(table):
            break
    else:
        raise SystemExit(f"no dv/tb/{unit}/tests.tsv, name the test with TEST=")
    with open(table) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip() and line[0] != "#"]
    names = [fields[0] for fields in rows if fields[-1] == "must-pass"]
    short = os.path.splitext(os.path.basename(relative))[0].replace("snp_", "", 1)
    matching = [name for name in names if re.search(rf"(^|_){short}(_|$)", name)]
    return ",".join(matching or names)


def command_draw(options):
    rows = read_table() if os.path.isfile(TABLE) else []
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    os.makedirs(WORK, exist_ok=True)
    source = os.path.join(WORK, "random_source")
    with open(source, "wb") as handle:
        handle.write(random.Random(SEED).randbytes(1 << 20))

    found = [c for c in candidates(options.unit) if (c[0], c[2]) not in taken]
    added = []
    for kind, wanted in (("control", (options.count + 1) // 2), ("data", options.count // 2)):
        pool = [c for c in found if c[3] == kind]
        keys = "".join(f"{index}\n" for index in range(len(pool)))
        order = subprocess.run(["shuf", f"--random-source={source}"], input=keys, text=True,
                               capture_output=True, check=True).stdout.split()
        picked = 0
        for index in order:
            if picked == wanted:
                break
            relative, number, text, _ = pool[int(index)]
            with open(os.path.join(ROOT, relative)) as handle:
                lines = handle.read().splitlines(True)
            start = next_id + len(added)
            for step in range(len(OPERATORS)):
                name, apply = OPERATORS[(start + step) % len(OPERATORS)]
                new = apply(text, expression_start(text))
                if not new or new == text:
                    continue
                indent = re.match(r"\s*", lines[number - 1]).group(0)
                mutated = lines[:number - 1] + [indent + new + "\n"] + lines[number:]
                if builds(options.unit, relative, "".join(mutated)):
                    break
            else:
                continue
            row = dict(id=f"M{start:03d}", file=relative, line=str(number), old=text, new=new,
                       operator=name, kind=kind,
                       test=options.test or default_tests(options.unit, relative),
                       result="-", waiver="-")
            added.append(row)
            picked += 1
            print(f"mutants: {row['id']} {kind} {relative}:{number} {name}: {text}  ->  {new}")
        if picked < wanted:
            print(f"mutants: only {picked} of {wanted} {kind} lines could be drawn")
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    write_table(rows + added)
    print(f"mutants: {len(added)} rows added to {os.path.relpath(TABLE, ROOT)}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("run")
    run.add_argument("rows", nargs="*", help="row ids to run, every row when none is given")
    run.add_argument("--cores", type=int, default=CPUS, help="cores that the rows may share")
    apply = commands.add_parser("apply")
    apply.add_argument("--row", required=True)
    apply.add_argument("--tree", required=True)
    apply.add_argument("--prefix", default="")
    draw = commands.add_parser("draw")
    draw.add_argument("--unit", required=True)
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--test", default="")
    options = parser.parse_args()
    if options.command == "apply":
        return command_apply(options)
    for tool in ("verilator", "shuf"):
        if shutil.which(tool) is None:
            raise SystemExit(f"{tool} not found")
    return command_run(options) if options.command == "run" else command_draw(options)


if __name__ == "__main__":
    sys.exit(main())
