#!/usr/bin/env python3
"""Write snp_sss test cases: grid symbols with SS/PBCH blocks and the actions of a test.

The PSS, SSS and PBCH DMRS come from py3gpp through the project's stimulus
package and are mapped as in 3GPP TS 38.211, 7.4.3.1. Each block goes through
a flat channel per antenna with a small delay, a residual CFO that turns the
phase from symbol to symbol, and AWGN, and is stored as 16-bit grid words with
an exponent per symbol and antenna. The expected values are the truth of the
stimulus: cell identity, SSB index, half-frame and integer shift.
"""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, ROOT)
from dv.stim import nr  # noqa: E402

SUBCARRIERS = 300
SSB_SUBCARRIERS = 240
SEARCH_FIRST = 30
SEARCH_BANK = 1
SYMBOL_SAMPLES = 548
FFT_SIZE = 512
FULL_SCALE = 2.0 ** 11
JOB_SEARCH = 0
JOB_SSB = 1


def ssb_block(cell_id, ibar, rng):
    """Four symbols of 240 subcarriers with unit-power REs, data in place of the DMRS for ibar -1."""
    block = np.zeros((4, SSB_SUBCARRIERS), dtype=complex)
    centre = 56 + np.arange(127)
    block[0, centre] = nr.pss(cell_id)
    block[2, centre] = nr.sss(cell_id)
    shift = cell_id % 4
    full = np.arange(SSB_SUBCARRIERS)
    edges = np.concatenate([np.arange(48), np.arange(192, 240)])
    if ibar < 0:
        dmrs = nr.random_qam(rng, 144, "QPSK")[1]
    else:
        dmrs = nr.pbch_dmrs(cell_id, ibar)
    used = 0
    for symbol, span in ((1, full), (2, edges), (3, full)):
        pilots = span[span % 4 == shift]
        data = span[span % 4 != shift]
        block[symbol, pilots] = dmrs[used:used + pilots.size]
        used += pilots.size
        block[symbol, data] = nr.random_qam(rng, data.size, "QPSK")[1]
    return block


def received(cell_id, ibar, first, snr_db, cfo, rng, amplitude=1.0, noise_on=True):
    """Grid symbols of both antennas, true values in units of the RE power."""
    block = amplitude * ssb_block(cell_id, ibar, rng)
    symbols = np.zeros((2, 4, SUBCARRIERS), dtype=complex)
    k = np.arange(SSB_SUBCARRIERS)
    noise = 10.0 ** (-snr_db / 20.0) if noise_on else 0.0
    for antenna in range(2):
        gain = rng.uniform(0.7, 1.3) * np.exp(2j * np.pi * rng.uniform())
        delay = rng.uniform(0.0, 3.0)
        response = gain * np.exp(-2j * np.pi * k * delay / FFT_SIZE)
        for symbol in range(4):
            turn = np.exp(2j * np.pi * cfo * symbol * SYMBOL_SAMPLES / FFT_SIZE)
            symbols[antenna, symbol, first + k] = block[symbol] * response * turn
        symbols[antenna] += noise / np.sqrt(2) * (rng.standard_normal((4, SUBCARRIERS)) +
                                                  1j * rng.standard_normal((4, SUBCARRIERS)))
    return symbols


def grid_words(symbols, exponents):
    """Stored 16-bit values, true value = stored 2^E, at 2^11 per unit RE."""
    words = []
    for symbol in range(4):
        parts = []
        for antenna in range(2):
            scaled = symbols[antenna, symbol] * FULL_SCALE / 2.0 ** exponents[symbol][antenna]
            re = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64) & 0xFFFF
            im = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64) & 0xFFFF
            parts.append((re, im))
        words.append([int(parts[0][0][i]) | int(parts[0][1][i]) << 16 |
                      int(parts[1][0][i]) << 32 | int(parts[1][1][i]) << 48
                      for i in range(SUBCARRIERS)])
    return words


class Case:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []

    def emit(self, *tokens):
        self.lines.append(" ".join(str(token) for token in tokens))

    def place(self, bank, first_sym, cell_id, ibar, first_sc, snr_db, cfo, spread=1,
              amplitude=1.0, packed=False, other=None):
        """Write four symbols, or the four packed slots of a search candidate."""
        symbols = received(cell_id, ibar, first_sc, snr_db, cfo, self.rng, amplitude)
        if other is not None:
            # A second cell at the same position, with its own channel and CFO
            other_cell, other_ibar, other_amplitude, other_cfo = other
            symbols += received(other_cell, other_ibar, first_sc, snr_db, other_cfo, self.rng,
                                other_amplitude, noise_on=False)
        exponents = [[int(self.rng.integers(-spread, spread + 1)) for _ in range(2)]
                     for _ in range(4)]
        for symbol, words in enumerate(grid_words(symbols, exponents)):
            self.emit("slot" if packed else "grid", bank, first_sym + symbol,
                      exponents[symbol][0] & 63, exponents[symbol][1] & 63)
            if packed:
                words = words[SEARCH_FIRST:SEARCH_FIRST + SSB_SUBCARRIERS]
            self.emit(" ".join(f"{word:016x}" for word in words))

    def candidate(self, cand, gen, cell_id, ibar, snr_db, offset, cfo=0.0, expect=True,
                  amplitude=1.0, other=None):
        """One candidate burst: SSB at grid subcarrier 30 + offset, in packed slots 4 cand."""
        bank, slot = SEARCH_BANK, 4 * cand
        cfo_in = int(self.rng.integers(-2000, 2001))
        self.place(bank, slot, cell_id, ibar, SEARCH_FIRST + offset, snr_db, cfo,
                   amplitude=amplitude, packed=True, other=other)
        timing = int(self.rng.integers(0, 1 << 31))
        self.emit("start", cand, gen, cell_id % 3, bank, slot, timing, cfo_in & 0xFFFF)
        if expect:
            # A candidate of noise alone has a record with any identity
            self.emit("expect_search", cand, cell_id if amplitude else -1, ibar, offset, gen,
                      timing, cfo_in, int(round(cfo * 4096)))

    def ssb_job(self, ctx, tag, bank, start, rb_start, k_ssb, cell_id, ibar, expect_ibar, snr_db,
                cfo, early=False):
        """An SSB job, dispatched before its symbols are written when early."""
        if not early:
            self.place(bank, start, cell_id, ibar, 12 * rb_start + k_ssb, snr_db, cfo)
        words = [0] * 6
        words[0] = JOB_SSB | tag << 4 | start << 18 | 4 << 22
        words[1] = int(self.rng.integers(0, 1 << 32))
        words[3] = rb_start << 14 | 20 << 19
        words[5] = (expect_ibar % 4) << 14 | (expect_ibar // 4) << 17 | k_ssb << 18
        self.emit("ssb", ctx, bank, *words)
        if early:
            self.emit("delay", 300)
            self.place(bank, start, cell_id, ibar, 12 * rb_start + k_ssb, snr_db, cfo)
        self.emit("expect_ssb", cell_id, ibar, int(ibar == expect_ibar), words[1], tag, ctx,
                  int(round(cfo * 4096)))


def search_job(case, ctx, tag, margin):
    case.emit("margin", margin)
    case.emit("search", ctx, JOB_SEARCH | tag << 4)


def build(test, rng):
    case = Case(rng)
    cells = rng.permutation(1008)
    if test == "ident":
        # Four cells at high SNR, shift 0
        search_job(case, 2, 5, 8)
        for cand in range(4):
            case.candidate(cand, 1, int(cells[cand]), int(rng.integers(0, 8)), 10.0, 0,
                           cfo=float(rng.uniform(-0.05, 0.05)))
        case.emit("wait_all")
        case.emit("end")
    elif test == "lead":
        # One cell and three candidates of noise alone: the cell leads. The search
        # ends, with the run level, before the candidates are served.
        search_job(case, 2, 4, 8)
        case.candidate(0, 1, int(cells[0]), int(rng.integers(0, 8)), 3.0, 0)
        for cand in range(1, 4):
            case.candidate(cand, 1, int(cells[cand]), 0, 0.0, 0, amplitude=0.0)
        case.emit("end_now")
        case.emit("expect_lead", 1)
    elif test == "lead_pbch":
        # The identity leads, but a cell without PBCH DMRS gives no PBCH lead
        search_job(case, 2, 4, 8)
        case.candidate(0, 1, int(cells[0]), -1, 3.0, 0)
        for cand in range(1, 4):
            case.candidate(cand, 1, int(cells[cand]), 0, 0.0, 0, amplitude=0.0)
        case.emit("end_now")
        case.emit("expect_lead", 0)
    elif test == "shift":
        # Every integer shift, margin zero so the lead stays low
        search_job(case, 1, 3, 0)
        for cand, offset in enumerate((-1, 0, 1)):
            case.candidate(cand, 0, int(cells[cand]), int(rng.integers(0, 8)), 6.0, offset)
        case.emit("wait_all")
        case.emit("expect_lead", 0)
        case.emit("end")
    elif test == "pbch":
        # Every SSB index and half-frame over two bursts of four candidates
        search_job(case, 0, 9, 8)
        ibars = rng.permutation(8)
        for cand in range(4):
            case.candidate(cand, 0, int(cells[cand]), int(ibars[cand]), 4.0, 0, expect=False)
        case.emit("wait_all")
        for cand in range(4):
            case.candidate(cand, 1, int(cells[4 + cand]), int(ibars[4 + cand]), 4.0, 0)
        case.emit("wait_all")
        case.emit("end")
    elif test == "stale":
        # A strong cell, then a weaker one under a new generation, which must win
        search_job(case, 3, 1, 8)
        case.candidate(0, 2, int(cells[0]), 1, 15.0, 0, expect=False)
        case.emit("wait_all")
        case.candidate(0, 3, int(cells[1]), 2, 0.0, 0)
        case.emit("wait_all")
        case.emit("end")
    elif test == "ssb":
        # SSB jobs of a known cell, one with the wrong expected hypothesis
        cell = int(cells[0])
        case.emit("cell", cell)
        case.ssb_job(4, 6, 0, 2, 3, 4, cell, 5, 5, 6.0, 0.03, early=True)
        case.emit("wait_jobs")
        case.ssb_job(5, 7, 1, 8, 0, 0, cell, 2, 3, 6.0, -0.04)
        case.emit("wait_jobs")
        case.ssb_job(1, 8, 0, 2, 4, 11, cell, 7, 7, 6.0, 0.0)
        case.ssb_job(2, 9, 1, 8, 2, 2, cell, 0, 0, 6.0, 0.0)
        case.emit("wait_jobs")
    elif test == "accum":
        # Four candidates over four bursts at low SNR with a small residual CFO
        search_job(case, 5, 12, 4)
        ids = [int(cell) for cell in cells[:4]]
        ibars = [int(rng.integers(0, 8)) for _ in range(4)]
        cfos = [float(rng.uniform(-0.03, 0.03)) for _ in range(4)]
        for burst in range(4):
            for cand in range(4):
                case.candidate(cand, 7, ids[cand], ibars[cand], -6.0, 0, cfo=cfos[cand],
                               expect=burst == 3)
            case.emit("wait_all")
        case.emit("end")
    elif test == "residual":
        # Residual CFOs between 0.13 and 0.2 subcarrier spacings, over two bursts
        search_job(case, 6, 13, 0)
        ids = [int(cell) for cell in cells[:4]]
        ibars = [int(rng.integers(0, 8)) for _ in range(4)]
        cfos = [0.13, -0.16, 0.2, -0.2]
        for burst in range(2):
            for cand in range(4):
                case.candidate(cand, 4, ids[cand], ibars[cand], 3.0, 0, cfo=cfos[cand],
                               expect=burst == 1)
            case.emit("wait_all")
        case.emit("end")
    elif test == "wrap":
        # Residual CFOs past the 0.23-spacing wrap of the PSS-to-SSS phase
        search_job(case, 6, 15, 0)
        ids = [int(cell) for cell in cells[:4]]
        ibars = [int(rng.integers(0, 8)) for _ in range(4)]
        cfos = [0.3, -0.3, 0.45, -0.45]
        for burst in range(2):
            for cand in range(4):
                case.candidate(cand, 4, ids[cand], ibars[cand], 3.0, 0, cfo=cfos[cand],
                               expect=burst == 1)
            case.emit("wait_all")
        case.emit("end")
    elif test == "found":
        # Two cells at 0 dB and two candidates of noise alone, over three bursts
        search_job(case, 3, 14, 0)
        ids = [int(cell) for cell in cells[:2]]
        ibars = [int(rng.integers(0, 8)) for _ in range(2)]
        cfos = [float(rng.uniform(-0.1, 0.1)) for _ in range(2)]
        for burst in range(3):
            for cand in range(4):
                if cand % 2:
                    case.candidate(cand, 2, int(cells[2 + burst]), 0, 0.0, 0, amplitude=0.0,
                                   expect=burst == 2)
                else:
                    case.candidate(cand, 2, ids[cand // 2], ibars[cand // 2], 0.0, 0,
                                   cfo=cfos[cand // 2], expect=burst == 2)
            case.emit("wait_all")
        case.emit("end")
    elif test == "q1":
        # Candidate 0: a stronger cell of the same root ranks first in the first burst,
        # and the true cell alone follows in the later bursts. Candidate 1 is a plain cell.
        search_job(case, 4, 10, 0)
        true_cell = int(cells[0])
        other_cell = 3 * ((true_cell // 3 + 97) % 336) + true_cell % 3
        ibars = [int(rng.integers(0, 8)) for _ in range(3)]
        cfos = [0.06, -0.12, float(rng.uniform(-0.1, 0.1))]
        for burst in range(3):
            if burst == 0:
                case.candidate(0, 5, true_cell, ibars[0], 3.0, 0, cfo=cfos[0], expect=False,
                               amplitude=0.5, other=(other_cell, ibars[1], 1.0, cfos[1]))
            else:
                case.candidate(0, 5, true_cell, ibars[0], 3.0, 0, cfo=cfos[0],
                               expect=burst == 2)
            case.candidate(1, 2, int(cells[1]), ibars[2], 0.0, 0, cfo=cfos[2], expect=burst == 2)
            case.emit("wait_all")
            if burst == 0:
                case.emit("expect_leader", 0, other_cell)
            elif burst == 2:
                case.emit("expect_leader", 0, true_cell)
        case.emit("end")
    elif test in ("reset", "hard_reset"):
        # Reset in mid-candidate, then a clean candidate
        search_job(case, 0, 2, 8)
        case.candidate(1, 0, int(cells[0]), 3, 10.0, 0, expect=False)
        case.emit("reset", 20000, int(test == "hard_reset"))
        search_job(case, 0, 2, 8)
        case.candidate(1, 0, int(cells[1]), 6, 10.0, 0)
        case.emit("wait_all")
        case.emit("end")
    else:
        raise SystemExit(f"sss_cases: unknown test {test}")
    case.emit("finish")
    return case.lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("test")
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    rng = np.random.default_rng(arguments.seed)
    lines = build(arguments.test, rng)
    with open(arguments.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"sss_cases: {arguments.test}, {len(lines)} lines in {arguments.output}")


if __name__ == "__main__":
    main()
