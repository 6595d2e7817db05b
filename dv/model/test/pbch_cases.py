#!/usr/bin/env python3
"""Write SSB grids with known PBCH bits for the PBCH model test."""

import argparse

import numpy as np
import py3gpp

SSB_SUBCARRIERS = 240
AMPLITUDE = 4096.0

# cell, RB_START, K_SSB, window advance, SNR in dB, path delays in samples, SSB index, half frame
CASES = [
    (0, 0, 0, 0, 30.0, (0.0, 1.0), 0, 0),
    (737, 2, 6, 0, 30.0, (0.0, 2.0, 3.5), 3, 1),
    (1003, 4, 11, 18, 25.0, (0.0, 1.5), 1, 0),
    (42, 3, 5, 36, 35.0, (0.0,), 2, 1),
    (514, 5, 0, 9, 30.0, (0.0, 0.7, 2.2), 0, 1),
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=7)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)
    lines = []
    for number, (cell, rb_start, k_ssb, advance, snr_db, delays, index, half) in enumerate(CASES):
        first = 12 * rb_start + k_ssb
        block = np.zeros((4, SSB_SUBCARRIERS), dtype=complex)
        ibar = index + 4 * half
        block.reshape(-1)[np.asarray(py3gpp.nrPBCHDMRSIndices(cell))] = py3gpp.nrPBCHDMRS(cell, ibar)
        pbch = np.asarray(py3gpp.nrPBCHIndices(cell))
        bits = rng.integers(0, 2, 2 * pbch.size)
        block.reshape(-1)[pbch] = np.asarray(py3gpp.nrSymbolModulate(bits, "QPSK"))

        # Two antennas, random path gains, the advance as a phase ramp over the bins
        carrier = first + np.arange(SSB_SUBCARRIERS)
        bins = carrier - 150
        noise = AMPLITUDE ** 2 * 10.0 ** (-snr_db / 10.0)
        lines.append(f"case {number} {cell} {rb_start} {k_ssb} {advance} {index} {half} "
                     f"{noise:.3f}")
        for antenna in range(2):
            gains = (rng.normal(size=len(delays)) + 1j * rng.normal(size=len(delays)))
            gains /= np.sqrt(np.sum(np.abs(gains) ** 2))
            response = sum(g * np.exp(-2j * np.pi * bins * d / 512.0) for g, d in zip(gains, delays))
            response = response * np.exp(-2j * np.pi * bins * advance / 512.0)
            received = AMPLITUDE * block * response[np.newaxis, :]
            received += np.sqrt(noise / 2.0) * (rng.normal(size=block.shape)
                                                + 1j * rng.normal(size=block.shape))
            if antenna == 0:
                first_antenna = received
        for symbol in range(4):
            for k in range(SSB_SUBCARRIERS):
                a, b = first_antenna[symbol, k], received[symbol, k]
                values = [int(round(v)) for v in (a.real, a.imag, b.real, b.imag)]
                lines.append(f"re {symbol} {first + k} " + " ".join(str(v) for v in values))
        for position, flat in enumerate(pbch):
            symbol, k = divmod(int(flat), SSB_SUBCARRIERS)
            lines.append(f"bits {symbol} {first + k} {bits[2 * position]} {bits[2 * position + 1]}")
    lines.append("end")
    with open(options.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"pbch_cases: {len(CASES)} cases into {options.out}")


if __name__ == "__main__":
    main()
