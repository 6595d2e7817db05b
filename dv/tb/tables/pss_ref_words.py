#!/usr/bin/env python3
"""Expected snp_pss_ref words from the py3gpp PSS.

The reference of root N_ID^(2) is the 128-point time-domain PSS at 1.92 Msps
with PSS subcarrier m on bin m - 64 (TS 38.211, 7.4.2.2.1 and 7.4.3.1).
Word s holds taps 8s to 8s + 7, bit 2k the sign of the real part and bit
2k + 1 the sign of the imaginary part of tap k, set for a negative part.
"""
import argparse

import numpy as np
import py3gpp

LENGTH = 128
SEGMENTS = 16
SEGMENT = 8
ZERO = 1e-9


def words(nid2):
    sequence = np.asarray(py3gpp.nrPSS(nid2), dtype=float)
    bins = np.arange(127) - 64
    index = np.arange(LENGTH)
    samples = np.exp(2j * np.pi * np.outer(index, bins) / LENGTH) @ sequence
    result = []
    for segment in range(SEGMENTS):
        word = 0
        for k in range(SEGMENT):
            value = samples[SEGMENT * segment + k]
            word |= int(value.real < -ZERO) << (2 * k) | int(value.imag < -ZERO) << (2 * k + 1)
        result.append(word)
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    options = parser.parse_args()
    lines = [f"{nid2} {segment} {word}" for nid2 in range(3)
             for segment, word in enumerate(words(nid2))]
    with open(options.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"pss_ref_words: {len(lines)} words into {options.out}")


if __name__ == "__main__":
    main()
