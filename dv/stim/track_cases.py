"""Tracking scenes written to dv/tests/cases"""
import argparse
import json
import os

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")

# TRK_CFG enables and gain fields
FREQ = 0x01
SCO = 0x02
TIMING = 0x04
DS_CLASS = 0x08
RECORD = 0x10


def gains(freq_kp=0, freq_ki=0, sco_k=0, time_k=0, time_hyst=0, path_thr=0):
    return (freq_kp << 8) | (freq_ki << 12) | (sco_k << 16) | (time_k << 20) | (time_hyst << 22) | (path_thr << 25)


def pdsch(slot, tag, dmrs=(2, 11), modulation="16QAM", layers=1, rb_start=0, rb_count=25, fmt=0,
          dmrs_type=1):
    job = {"tag": tag % 16}

    # Later jobs are pushed one slot and a half ahead, to stay within the queue depth
    if slot >= 4:
        job["push_at"] = -11520
    if fmt:
        job["format"] = 1
    return {"slot_index": slot, "start_symbol": 0, "symbols": 14, "rb_start": rb_start,
            "rb_count": rb_count, "modulation": modulation, "layers": layers,
            "dmrs": {"type": dmrs_type, "symbols": list(dmrs), "length": 1, "cdm_groups_without_data": 2,
                     "ports": [0, 1][:layers], "n_scid": 0, "scrambling_id": 17},
            "job": job}


def nco_inc(hz):
    return int(round(hz / 7.68e6 * 2 ** 32))


def scene(seed, slots, channel, jobs, registers, ports=1, snr_db=30.0, backoff_db=12.0, setup=None):
    extra = dict(setup or {})
    extra["registers"] = registers
    return {"seed": seed, "slots": slots, "lead_samples": 1024,
            "carrier": {"n_rb": 25, "crb_offset": 0, "frequency_hz": 0.0},
            "cells": [{"cell_id": 17, "ports": ports, "channel": channel, "pdsch": jobs}],
            "receiver": {"snr_db": snr_db, "backoff_db": backoff_db},
            "setup": extra}


def cases():
    # Slowly moving CFO under the frequency loop
    yield "track_cfo_ramp", scene(
        71, 16,
        {"profile": "identity", "cfo_hz": 1500.0, "cfo_ramp_hz_per_s": 10000.0, "cfo_phase": 0.3},
        [pdsch(slot, slot) for slot in range(16)],
        {"TRK_CFG": FREQ | gains(freq_kp=1)})

    # Sample-clock offset of 20 ppm under the drift and timing loops
    for name, slots in (("track_sco", 40), ("track_sco_long", 200)):
        yield name, scene(
            72, slots,
            {"profile": "identity", "sco_ppm": 20.0},
            [pdsch(slot, slot) for slot in range(slots)],
            {"TRK_CFG": SCO | TIMING | gains(sco_k=1, time_k=0, time_hyst=1)},
            setup={"window": 8})

    # The same offset with the drift loop alone
    yield "track_sco_only", scene(
        75, 40,
        {"profile": "identity", "sco_ppm": 20.0},
        [pdsch(slot, slot) for slot in range(40)],
        {"TRK_CFG": SCO | gains(sco_k=1)},
        setup={"window": 8})

    # A timing step of the loop moves the windows of a slot whose symbol 0 carries DMRS.
    # ORIGIN stays at the lead, because by default it follows the first slot's arrival,
    # which would leave the path at the start of the useful part.
    yield "track_timing_dmrs", scene(
        73, 8,
        {"profile": "identity", "delay_samples": 7.0},
        [pdsch(slot, slot, dmrs=(0, 7)) for slot in range(8)],
        {"TRK_CFG": TIMING | gains(time_k=0, time_hyst=0)},
        setup={"window": 18, "origin": 1024})

    # The same with type 2 DMRS, whose LS comb repeats every 85.3 samples
    yield "track_timing_type2", scene(
        76, 8,
        {"profile": "identity", "delay_samples": 9.0},
        [pdsch(slot, slot, dmrs=(0, 7), dmrs_type=2) for slot in range(8)],
        {"TRK_CFG": TIMING | gains(time_k=0, time_hyst=0)},
        setup={"window": 18, "origin": 1024})

    # A residual CFO of 2 % of a spacing left by the search, pulled in by the frequency
    # loop. The first eight slots send equalized symbols, so the LLRs count after pull-in.
    # Slots 16 to 19 take the tags of LLR slots, because the testbench keeps one output
    # format per tag from the setup on.
    yield "track_freq_pull", scene(
        77, 20,
        {"profile": "identity", "cfo_hz": 1500.0, "cfo_phase": 1.1},
        [pdsch(slot, slot if slot < 16 else slot - 8, fmt=int(slot < 8)) for slot in range(20)],
        {"TRK_CFG": FREQ | gains(freq_kp=1), "NCO_INC": nco_inc(1200.0)})

    # The frequency loop locked, then a step of 2 % of a spacing at the boundary of slot 8,
    # where software moves NCO_INC. Slots 8 to 13 send equalized symbols.
    yield "track_freq_step", scene(
        78, 20,
        {"profile": "identity", "cfo_hz": 1500.0, "cfo_phase": 0.4},
        [pdsch(slot, slot, fmt=int(8 <= slot < 14)) for slot in range(20)],
        {"TRK_CFG": FREQ | gains(freq_kp=1), "NCO_INC": nco_inc(1500.0)},
        setup={"timed": [{"at": 8 * 7680 - 3000, "register": "NCO_INC",
                          "value": nco_inc(1200.0)}]})

    # The 20 ppm scene with CTRL.ENABLE low from slot 8 to just before slot 50, resumed with
    # ORIGIN unchanged. The first job after the restart is pushed only once ENABLE is set,
    # because ENABLE must not be low while a job is queued.
    restart_slots = list(range(8)) + list(range(50, 58))
    restart_jobs = [pdsch(slot, number) for number, slot in enumerate(restart_slots)]
    restart_jobs[8]["job"]["push_at"] = -5000
    yield "track_sco_restart", scene(
        79, 58,
        {"profile": "identity", "sco_ppm": 20.0},
        restart_jobs,
        {"TRK_CFG": SCO | TIMING | RECORD | gains(sco_k=1, time_k=0, time_hyst=1)},
        setup={"window": 8,
               "timed": [{"at": 8 * 7680 + 5000, "register": "CTRL", "value": 0},
                         {"at": 50 * 7680 - 6000, "register": "CTRL", "value": 1}]})

    # Drift across a long idle gap between two groups of jobs
    # At 50 ppm the delay moves 0.38 samples within a slot, so the jobs interpolate in time
    busy = list(range(12)) + list(range(40, 46))
    gap_jobs = [pdsch(slot, slot) for slot in busy]
    for job in gap_jobs:
        job["job"]["doppler"] = 1
    yield "track_drift_gap", scene(
        74, 46,
        {"profile": "identity", "sco_ppm": 50.0},
        gap_jobs,
        {"TRK_CFG": SCO | gains(sco_k=1)},
        setup={"window": 8})


# Estimator classes and the channel and SNR each one is built for
WIENER = [(0, 3, "short", 24.0), (1, 2, "medium_150ns", 15.0), (2, 1, "medium_400ns", 8.0),
          (3, 0, "long", 2.0)]


def wiener_cases():
    for ds_class, snr_class, profile, snr_db in WIENER:
        job = pdsch(0, 5, dmrs=(2,), modulation="QPSK", fmt=1)
        job["job"].update({"ds_ovr": 1, "ds_class": ds_class, "snr_ovr": 1, "snr_class": snr_class})
        yield f"wiener_ds{ds_class}_snr{snr_class}", scene(
            80 + ds_class, 1, {"profile": profile, "doppler_hz": 0.0}, [job], {},
            ports=1, snr_db=snr_db)

    # One RB on an empty carrier at full scale
    yield "fft_one_rb_full", scene(
        90, 1, {"profile": "identity"}, [pdsch(0, 6, dmrs=(2,), rb_start=10, rb_count=1, fmt=1)],
        {}, snr_db=30.0, backoff_db=6.0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    for name, config in list(cases()) + list(wiener_cases()):
        path = os.path.join(CASES, name + ".json")
        with open(path, "w") as handle:
            json.dump(config, handle, indent=1)
            handle.write("\n")
        print(f"track_cases: wrote {os.path.relpath(path, ROOT)}")


if __name__ == "__main__":
    main()
