# OFDM at 7.68 Msps

import numpy as np

from .nr import SYMBOLS_PER_SLOT

SAMPLE_RATE = 7.68e6
FFT_SIZE = 512
SUBCARRIER_SPACING = 15e3
CP_LONG = 40
CP_SHORT = 36
SLOT_SAMPLES = 7680
SUBCARRIERS = 300

CP_LENGTHS = np.array([CP_LONG if symbol in (0, 7) else CP_SHORT
                       for symbol in range(SYMBOLS_PER_SLOT)])
SYMBOL_OFFSETS = np.concatenate([[0], np.cumsum(CP_LENGTHS + FFT_SIZE)[:-1]])


def bins(subcarriers=SUBCARRIERS):
    """FFT bin of each carrier subcarrier (subcarrier 150 sits on DC)."""
    return (np.arange(subcarriers) - subcarriers // 2) % FFT_SIZE


def upconversion_phase(symbol, carrier_hz):
    """Phase of the TS 38.211 5.4 upconversion term for one symbol of a slot.

    At 15 kHz a slot is a subframe, so time counts from the slot start.
    """
    start = SYMBOL_OFFSETS[symbol] + CP_LENGTHS[symbol]
    return -2.0 * np.pi * ((carrier_hz * start / SAMPLE_RATE) % 1.0)


def modulate_slot(grid, carrier_hz=0.0):
    """One slot of a (14, 300) grid to 7,680 samples, unitary IFFT."""
    grid = np.asarray(grid, dtype=complex)
    slot = np.zeros(SLOT_SAMPLES, dtype=complex)
    index = bins(grid.shape[1])
    for symbol in range(SYMBOLS_PER_SLOT):
        spectrum = np.zeros(FFT_SIZE, dtype=complex)
        spectrum[index] = grid[symbol] * np.exp(1j * upconversion_phase(symbol, carrier_hz))
        body = np.fft.ifft(spectrum) * np.sqrt(FFT_SIZE)
        cp = CP_LENGTHS[symbol]
        start = SYMBOL_OFFSETS[symbol]
        slot[start:start + cp] = body[-cp:]
        slot[start + cp:start + cp + FFT_SIZE] = body
    return slot


def demodulate_slot(samples, carrier_hz=0.0, advance=0, subcarriers=SUBCARRIERS):
    """7,680 samples of one slot to a (14, 300) grid.

    The FFT window of each symbol starts advance samples early, and the
    linear phase this causes is removed, as is the upconversion term.
    """
    samples = np.asarray(samples)
    grid = np.zeros((SYMBOLS_PER_SLOT, subcarriers), dtype=complex)
    signed = np.arange(subcarriers) - subcarriers // 2
    index = bins(subcarriers)
    for symbol in range(SYMBOLS_PER_SLOT):
        start = SYMBOL_OFFSETS[symbol] + CP_LENGTHS[symbol] - advance
        spectrum = np.fft.fft(samples[start:start + FFT_SIZE]) / np.sqrt(FFT_SIZE)
        values = spectrum[index] * np.exp(2j * np.pi * signed * advance / FFT_SIZE)
        grid[symbol] = values * np.exp(-1j * upconversion_phase(symbol, carrier_hz))
    return grid
