#!/usr/bin/env python3
"""Cell-search target on the bit-exact reference model"""
import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, ROOT)

from dv.stim import files, jobs, ofdm, scene, search, trials  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "search_target.json")
WORK = os.path.join(ROOT, "build", "targets")
DRIVER = os.path.join(WORK, "search_trial")

# Requirement figures
SHARE_LIMIT = 0.90
TARGET_TRIALS = 200
BURST_LIMIT = 4
CFO_LIMIT = 0.02 * (1 << search.CFO_FRACTION_BITS)
TIMING_TOLERANCE = 16
FINE_WRAP = 1914


def build_driver():
    sources = sorted(os.path.join(ROOT, "dv", "model", name)
                     for name in os.listdir(os.path.join(ROOT, "dv", "model"))
                     if name.endswith(".c"))
    command = ["cc", "-std=c99", "-O2", "-Wall", "-Wextra", "-I" + os.path.join(ROOT, "dv", "model")]
    command += sources + [os.path.join(ROOT, "dv", "model", "test", "search_trial.c"), "-lm",
                          "-o", DRIVER]
    os.makedirs(WORK, exist_ok=True)
    subprocess.run(command, check=True)


def run_trial(seed, snr_db=None):
    """One trial: stimulus, the model's records and the verdict."""
    with open(CASE) as handle:
        config = json.load(handle)
    config["seed"] = seed
    if snr_db is not None:
        config["receiver"]["snr_db"] = snr_db
    config = trials.expand(config)
    result = scene.build(config)
    prefix = os.path.join(WORK, f"trial_{seed}")
    origin = files.origin_of(result)
    job_list = jobs.collect_jobs(result["config"], origin)
    jobs.write_setup(prefix + ".setup", jobs.setup_writes(result["config"], origin), job_list)
    files.write_samples_binary(prefix + ".bin", result["adc"])
    truth = search.truth(result, origin)
    tail = search.period_samples(config["search"])
    start = (origin + config["search"].get("slot_index", 0) * ofdm.SLOT_SAMPLES +
             config["search"].get("t_offset", 0))
    run = subprocess.run([DRIVER, prefix + ".setup", prefix + ".bin", str(tail)],
                         capture_output=True, text=True)
    os.remove(prefix + ".bin")
    drawn = config["drawn"]
    outcome = {"seed": seed, "drawn": drawn, "code": run.returncode, "records": [],
               "identity": False, "cfo": False, "message": ""}
    if run.returncode != 0:
        lines = (run.stdout + run.stderr).strip().splitlines()
        outcome["message"] = lines[-1] if lines else f"driver exited with {run.returncode}"
        return outcome
    for line in run.stdout.splitlines():
        if line.startswith("R "):
            outcome["records"].append([int(word, 16) for word in line.split()[1:5]])
    judge(outcome, truth, start + BURST_LIMIT * tail)
    return outcome


def judge(outcome, truth, limit):
    """The record with the largest accumulated SSS metric is the search's answer."""
    records = [r for r in outcome["records"] if (r[0] >> 28) & 3 == 0 and r[0] >> 31]
    if not records:
        outcome["message"] = "no search record"
        return

    # Fail a search that took a burst after the first four
    late = [r for r in records if r[1] >= limit]
    if late:
        outcome["late"] = True
        outcome["message"] = (f"{len(late)} of {len(records)} records from a burst after "
                              f"the first {BURST_LIMIT}")
        return
    best = max(records, key=lambda r: ((r[3] >> 16) & 0xFFFF, -((r[0] >> 14) & 3)))
    cell = best[0] & 0x3FF
    index = (best[0] >> 10) & 7
    half_frame = (best[0] >> 13) & 1
    cfo = (best[2] & 0xFFFF) - ((best[2] & 0x8000) << 1)
    found = (best[0] >> 20) & 1
    match = [row for row in truth if row["cell_id"] == cell
             and abs((int(round(row["pss_sample"])) & 0xFFFFFFFF) - best[1]) <= TIMING_TOLERANCE]
    outcome["identity"] = bool(found and match and match[0]["ssb_index"] == index
                               and match[0]["half_frame"] == half_frame)
    true_cfo = truth[0]["cfo_units"] if truth else 0
    outcome["cfo"] = abs(cfo - true_cfo) < CFO_LIMIT
    outcome["cell"] = cell
    outcome["found"] = found
    outcome["residual"] = cfo - true_cfo
    outcome["true_records"] = sum(
        1 for r in records if any(row["cell_id"] == r[0] & 0x3FF and abs(
            (int(round(row["pss_sample"])) & 0xFFFFFFFF) - r[1]) <= TIMING_TOLERANCE
            for row in truth))
    outcome["message"] = (f"cell {cell} SSB {index} found {found} CFO {cfo} "
                          f"(sent {true_cfo}, residual {cfo - true_cfo}), "
                          f"{outcome['true_records']} of {len(records)} records on a sent SSB")


def breakdown(outcomes):
    """Counts of the ways a trial misses, from the verdicts of judge()."""
    wrong = [item for item in outcomes if not item["identity"]]
    right = [item for item in outcomes if item["identity"] and not item["cfo"]]
    lines = [f"{len(wrong)} wrong answers"]
    lines.append(f"  {sum(1 for item in wrong if item.get('late'))} "
                 f"with records from a burst after the first {BURST_LIMIT}")
    unplaced = [item for item in wrong if item.get("true_records", 0) == 0 and not item.get("late")]
    lines.append(f"  {len(unplaced)} with no record on a transmitted SSB")
    named = [item for item in wrong if item.get("cell") == item["drawn"]["cell_id"]]
    lines.append(f"  {len(named)} naming the right cell, "
                 f"{sum(1 for item in named if not item.get('found'))} of them without the found bit")
    lines.append(f"{len(right)} right answers with the CFO outside the bound")
    wraps = sum(1 for item in right if abs(abs(item.get("residual", 0)) - FINE_WRAP) < 240)
    lines.append(f"  {wraps} of them off by about {FINE_WRAP} units, the fine CFO wrap")
    return lines


def select_seeds(base, options):
    """Seeds from the first one on, kept when their drawn trial fits the filters."""
    seeds = []
    seed = options.first_seed
    while len(seeds) < options.trials:
        config = dict(base)
        config["seed"] = seed
        drawn = trials.expand(config)["drawn"]
        offset = abs(drawn["cfo_subcarriers"] - (int(drawn["cfo_subcarriers"] // 1) + 0.5))
        if ((options.profile is None or drawn["profile"] == options.profile) and
                (options.boundary is None or offset <= options.boundary)):
            seeds.append(seed)
        seed += 1
    if options.profile is not None or options.boundary is not None:
        print(f"targets: {len(seeds)} trials kept from seeds {options.first_seed} to {seed - 1} "
              f"(profile {options.profile or 'any'}, CFO within "
              f"{options.boundary if options.boundary is not None else 'any'} of a boundary); "
              "a characterization that cannot pass", flush=True)
    return seeds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=TARGET_TRIALS)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--snr", type=float,
                        help="another SNR per antenna, to characterize the search only")
    parser.add_argument("--profile", choices=trials.PROFILES,
                        help="only trials that draw this delay profile, to characterize only")
    parser.add_argument("--boundary", type=float,
                        help="only trials whose CFO lies within this many spacings of a "
                        "hypothesis boundary (a half-integer), to characterize only")
    options = parser.parse_args()

    print("targets: cell search on the bit-exact C reference model, not on the RTL. "
          f"{options.trials} trials of four 20 ms bursts are about "
          f"{options.trials * 4 * 153600 * 10 / 1e9:.2f} x 10^9 clock cycles, far beyond "
          "RTL simulation speed. A few short trials run on the RTL, bit-exact against the "
          "model, in make test (top_search_trial_*).", flush=True)
    with open(CASE) as handle:
        base = json.load(handle)
    if options.snr is not None:
        base["receiver"]["snr_db"] = options.snr
        print("targets: the SNR differs from the requirement's -6 dB, so the run is a "
              "characterization and not the target", flush=True)
    print(f"targets: {base['receiver']['snr_db']} dB SNR per antenna, CFO uniform in "
          f"+-{base['trial']['cfo_range']} subcarrier spacings, profiles "
          f"{', '.join(base['trial'].get('profiles', trials.PROFILES))}, "
          f"{base['search']['bursts']} periods of {base['search']['period_slots']} ms "
          "(SEARCH_CFG.BURSTS), PSS in every period and SSS bursts from the second on. A search "
          f"whose records come from a burst after the first {BURST_LIMIT} misses.", flush=True)
    build_driver()

    started = time.time()
    outcomes = []
    seeds = select_seeds(base, options)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {pool.submit(run_trial, seed, options.snr): seed for seed in seeds}
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            outcomes.append(outcome)
            drawn = outcome["drawn"]
            print(f"[{len(outcomes)}/{options.trials}] seed {outcome['seed']}: cell "
                  f"{drawn['cell_id']} CFO {drawn['cfo_subcarriers']:+.3f} {drawn['profile']}: "
                  f"identity {'ok' if outcome['identity'] else 'MISS'}, CFO "
                  f"{'ok' if outcome['cfo'] else 'MISS'}, {outcome['message']}", flush=True)
            if outcome["code"] != 0:
                for other in futures:
                    other.cancel()
                print(f"targets: the model could not run trial {outcome['seed']}: "
                      f"{outcome['message']}")
                print("FAIL")
                return 1

    outcomes.sort(key=lambda item: item["seed"])
    identity = sum(item["identity"] for item in outcomes) / len(outcomes)
    cfo = sum(item["cfo"] for item in outcomes) / len(outcomes)
    with open(os.path.join(WORK, "search.json"), "w") as handle:
        json.dump(outcomes, handle, indent=1)
        handle.write("\n")
    print(f"targets: {len(outcomes)} trials in {time.time() - started:.0f} s")
    print(f"targets: correct identity and SSB index in {100 * identity:.1f} % "
          f"(target at least {100 * SHARE_LIMIT:.0f} %)")
    print(f"targets: residual CFO under 2 % of a subcarrier spacing in {100 * cfo:.1f} % "
          f"(target at least {100 * SHARE_LIMIT:.0f} %)")
    for line in breakdown(outcomes):
        print(f"targets: {line}")
    target_run = (options.snr is None and options.trials == TARGET_TRIALS and options.first_seed == 1
                  and options.profile is None and options.boundary is None)
    if not target_run:
        print(f"targets: not the {TARGET_TRIALS} fixed-seed trials at -6 dB, so the run is a "
              "characterization and cannot pass")
    ok = identity >= SHARE_LIMIT and cfo >= SHARE_LIMIT and target_run
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
