#!/usr/bin/env python3
"""Random-slot sweep over a seed range"""
import argparse
import concurrent.futures
import copy
import os
import re
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "scripts"))

import run_tests  # noqa: E402

TEMPLATE = "top_random_31"
OUT = os.path.join(ROOT, "build", "sweep")


def parse_seeds(text):
    """Seeds from a list such as 100-199 or 5,9,40-49."""
    seeds = []
    for part in text.split(","):
        first, _, last = part.strip().partition("-")
        seeds += range(int(first), int(last or first) + 1)
    return seeds


def seed_test(template, seed):
    test = copy.copy(template)
    test.name = f"sweep_{seed}"
    test.run_dir = os.path.join(OUT, f"seed_{seed}")
    test.plusargs = [re.sub(r"^\+(stim_seed|seed)=\d+$", rf"+\1={seed}", argument)
                     for argument in template.plusargs]
    return test


def first_error(test):
    with open(os.path.join(test.run_dir, "sim.log"), errors="replace") as handle:
        for line in handle:
            if "ERROR" in line or "%Error" in line or "TEST FAILED" in line:
                return line.strip()
    return test.result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="100-199", help="for example 100-199 or 5,9,40-49")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    options = parser.parse_args()
    seeds = parse_seeds(options.seeds)

    # Build the top-level bench in its own folder, so that a rebuild elsewhere does not touch it
    templates = [test for test in run_tests.load_tests() if test.name == TEMPLATE]
    if not templates:
        raise SystemExit(f"sweep: test {TEMPLATE} is not registered")
    template = templates[0]
    template.build_dir = os.path.join(OUT, "build")
    print(f"sweep: {len(seeds)} seeds of {TEMPLATE}, {options.jobs} in parallel", flush=True)
    if not run_tests.build(template, 0):
        print("sweep: build failed")
        return 1

    # Run every seed
    tests = [seed_test(template, seed) for seed in seeds]
    started = time.time()
    done = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_tests.run, test, options.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test = future.result()
            done += 1
            line = f"[{done}/{len(tests)}] {test.result:7} seed {test.name[6:]} ({test.seconds:.1f} s)"
            if test.result != "PASS":
                line += f": {first_error(test)}"
            print(line, flush=True)

    # Summarize
    failing = [test for test in tests if test.result != "PASS"]
    with open(os.path.join(OUT, "sweep.tsv"), "w") as handle:
        for test in tests:
            handle.write(f"{test.name[6:]}\t{test.result}\t{test.seconds:.1f}\n")
    names = " ".join(test.name[6:] for test in failing) or "none"
    print(f"sweep: {len(tests) - len(failing)} passed, {len(failing)} failed in "
          f"{time.time() - started:.0f} s, failing seeds: {names}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
