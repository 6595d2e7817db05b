#!/usr/bin/env python3
"""Record the ports of one top-level RTL test for the netlist replay"""
import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import run_tests  # noqa: E402

RECORDER = "dv/tb/gl/tb_gl_record.sv"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", help="test name from dv/tb/top/tests.tsv")
    parser.add_argument("output", help="port file to write")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    arguments = parser.parse_args()

    # Take the registered test and add the recorder to its sources
    tests = [test for test in run_tests.load_tests() if test.name == arguments.test]
    if len(tests) != 1 or tests[0].bench != "top" or tests[0].command:
        raise SystemExit(f"gl record: {arguments.test} is not a top-level test")
    test = tests[0]
    test.sources.append(RECORDER)
    test.build_dir = os.path.join(ROOT, "build", "gl", "tb_top_record")
    test.run_dir = os.path.join(ROOT, "build", "gl", "record", test.name)
    output = os.path.abspath(arguments.output)
    test.plusargs.append(f"+gl_record={output}")

    print(f"gl record: building {test.top} with {RECORDER}", flush=True)
    if not run_tests.build(test, arguments.jobs):
        raise SystemExit("gl record: FAIL, build failed")
    print(f"gl record: running {test.name}", flush=True)
    run_tests.run(test, arguments.timeout)
    print(f"gl record: {test.name} {test.result} in {test.seconds:.0f} s", flush=True)
    if test.result != "PASS":
        print(run_tests.tail(os.path.join(test.run_dir, "sim.log")), flush=True)
        raise SystemExit("gl record: FAIL, the RTL run did not pass")
    with open(output) as handle:
        lines = sum(1 for _ in handle)
    if lines == 0:
        raise SystemExit(f"gl record: FAIL, no cycles in {output}")
    print(f"gl record: {lines} cycles in {output}", flush=True)


if __name__ == "__main__":
    main()
