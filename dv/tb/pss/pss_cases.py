#!/usr/bin/env python3
"""Write one snp_pss test case: search taps, burst schedule and expected cells."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.stim import nr  # noqa: E402

FFT_SIZE = 512
CP = 36
SSB_CENTER = 120
PSS_FIRST = 56
FULL_SCALE = 32767

# Cell: root, PSS start (first useful sample) from the burst, CFO in subcarriers, SNR in dB
CASES = {
    "hyp_m2": dict(cells=[(0, 2000, -2.0, 0.0)], periods=3),
    "hyp_m1": dict(cells=[(1, 3100, -1.1, 0.0)], periods=3),
    "hyp_0": dict(cells=[(2, 1500, 0.2, 0.0)], periods=3),
    "hyp_p1": dict(cells=[(0, 4000, 0.9, 0.0)], periods=3),
    "hyp_p2": dict(cells=[(1, 2600, 2.3, 0.0)], periods=3),
    "boundary": dict(cells=[(2, 2200, 0.5, 0.0), (0, 5200, -1.5, 0.0)], periods=3),
    "two_cells": dict(cells=[(1, 1800, 0.3, 3.0), (1, 2100, -0.4, 0.0)], periods=3),
    "lock": dict(cells=[(0, 1400, 0.0, 6.0), (1, 2500, 0.4, 6.0), (2, 5000, -0.3, 6.0)],
                 gone=[(0, 6200, 1.1, -3.0)], late=[(1, 3900, -1.2, 9.0)], periods=5, lock=True),
    "rank": dict(cells=[(0, 1400, 0.0, 3.0), (1, 2600, 0.0, 3.0), (2, 3800, 0.0, 3.0)],
                 gone=[(0, 5000, 0.0, 0.0)], late=[(1, 6200, 0.0, 4.0)], periods=4),
    "buried": dict(cells=[(2, 3000, 0.3, 0.0)],
                   first=[(0, 1000, 0.0, 3.0), (1, 2000, 0.0, 3.0), (0, 4500, 0.0, 3.0),
                          (1, 6000, 0.0, 3.0)], periods=4),
    "shared_root": dict(cells=[], drift=[(1, 1999, 0.3, 9.0, 2), (1, 2011, 0.3, 3.0, 2)], periods=4),
    "drift": dict(cells=[], drift=[(1, 2500, 0.3, -3.0, 3)], periods=6),
    "full": dict(cells=[(1, 3300, -0.8, 0.0)], periods=7, threshold=24),
    "half": dict(cells=[(2, 3000, 2.45, -3.0), (0, 5200, -0.5, -3.0)], periods=3),
    "noise": dict(cells=[], periods=3, threshold=112),
    "full_load": dict(cells=[(2, 2900, -0.7, 0.0)], periods=3, gap=8),
    "low_snr": dict(cells=[(1, 3300, 1.4, -6.0)], periods=5),
    "srst": dict(cells=[(1, 2300, 0.6, 3.0)], periods=5, restart=True),
    "reset": dict(cells=[(2, 4100, -0.6, 3.0)], periods=5, restart=True),
}
PERIOD = 8192


def pss_symbol(root, cfo, start_phase):
    """One PSS symbol (CP and body) at unit mean power over the occupied bins."""
    spectrum = np.zeros(FFT_SIZE, dtype=complex)
    sequence = nr.pss(root)
    for m in range(127):
        spectrum[(PSS_FIRST + m - SSB_CENTER) % FFT_SIZE] = sequence[m]
    body = np.fft.ifft(spectrum) * FFT_SIZE / np.sqrt(127)
    symbol = np.concatenate([body[-CP:], body])
    index = np.arange(-CP, FFT_SIZE)
    return symbol * np.exp(2j * np.pi * cfo * index / FFT_SIZE + 1j * start_phase)


def build(name, seed):
    case = CASES[name]
    rng = np.random.default_rng(seed)
    periods = case["periods"]
    lead = 64
    total = lead + PERIOD * periods + 64
    signal = np.zeros((2, total), dtype=complex)
    cells = []
    for kind in ("cells", "late", "gone", "first", "drift"):
        for cell in case.get(kind, []):
            root, start, cfo, snr = cell[:4]
            step = cell[4] if kind == "drift" else 0
            first = 1 if kind == "late" else 0
            last = 1 if kind == "first" else periods
            amplitude = 10 ** (snr / 20)
            for period in range(first, last):
                begin = lead + PERIOD * period + start + step * period
                gains = (rng.normal(size=2) + 1j * rng.normal(size=2)) / np.sqrt(2)
                gains /= np.abs(gains)
                for antenna in range(2):
                    phase = 2 * np.pi * cfo * (begin - lead) / FFT_SIZE
                    piece = pss_symbol(root, cfo, phase) * gains[antenna] * amplitude
                    signal[antenna, begin - CP:begin + FFT_SIZE] += piece
            # A drifting cell is checked where the last merged period saw it
            cells.append(dict(root=root, timing=start + step * (periods - 2), cfo=cfo, snr=snr,
                              kind=kind))
    # Noise at unit power per sample, which is the PSS power inside its band
    noise = (rng.normal(size=(2, total)) + 1j * rng.normal(size=(2, total))) / np.sqrt(2)
    received = signal + noise * np.sqrt(FFT_SIZE / 127)
    scale = 1500.0
    taps = np.round(received * scale)
    taps = np.clip(taps.real, -FULL_SCALE, FULL_SCALE) + 1j * np.clip(taps.imag, -FULL_SCALE, FULL_SCALE)
    return dict(name=name, seed=seed, lead=lead, period=PERIOD, periods=periods, cells=cells,
                threshold=case.get("threshold", 48), gap=case.get("gap", 10),
                lock=case.get("lock", False), restart=case.get("restart", False), taps=taps)


def write(case, folder):
    os.makedirs(folder, exist_ok=True)
    taps = case["taps"]
    with open(os.path.join(folder, "taps.hex"), "w") as handle:
        for index in range(taps.shape[1]):
            words = []
            for antenna in (1, 0):
                words.append(int(taps[antenna, index].imag) & 0xFFFF)
                words.append(int(taps[antenna, index].real) & 0xFFFF)
            handle.write("".join(f"{word:04x}" for word in words) + "\n")
    with open(os.path.join(folder, "case.txt"), "w") as handle:
        handle.write(f"{taps.shape[1]} {case['lead']} {case['period']} {case['periods']} "
                     f"{case['threshold']} {case['gap']} {int(case['lock'])} {int(case['restart'])}\n")
    # Expected cells: root, timing, CFO in 2^-12 subcarriers, lowest and highest
    # hypothesis, and whether the cell must be in the final table (0 no, 1 yes,
    # 2 yes but not after the first merge, 3 either)
    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        handle.write(f"{len(case['cells'])}\n")
        for cell in case["cells"]:
            kept = {"gone": 0, "first": 3}.get(cell["kind"], 1)
            if kept == 1 and any(other["kind"] == "first" for other in case["cells"]):
                kept = 2
            cfo = cell["cfo"]
            low = high = int(np.floor(cfo + 0.5))
            if cfo * 2 == np.floor(cfo * 2) and cfo != np.floor(cfo):
                low, high = int(np.floor(cfo)), int(np.floor(cfo)) + 1
            handle.write(f"{cell['root']} {cell['timing']} {int(round(cfo * 4096))} {low} {high} "
                         f"{kept}\n")
    meta = {key: value for key, value in case.items() if key != "taps"}
    with open(os.path.join(folder, "case.json"), "w") as handle:
        json.dump(meta, handle, indent=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", choices=sorted(CASES))
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    case = build(arguments.name, arguments.seed)
    write(case, arguments.folder)
    print(f"pss_cases: {arguments.name} seed {arguments.seed}, {case['taps'].shape[1]} samples, "
          f"{len(case['cells'])} cells")


if __name__ == "__main__":
    main()
