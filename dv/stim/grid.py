# Resource grids for one cell

import numpy as np

from . import nr
from .nr import SLOTS_PER_FRAME, SUBCARRIERS_PER_RB, SYMBOLS_PER_SLOT

SSB_SUBCARRIERS = 240
SSB_RBS = 20

# First SSB subcarrier that a search expects, SSB subcarrier 120 on FFT bin 0
SSB_SEARCH_FIRST = 30

# RE kinds in the map that goes with every grid
RE_EMPTY = 0
RE_DATA = 1
RE_DMRS = 2
RE_PSS = 3
RE_SSS = 4
RE_PBCH = 5
RE_PBCH_DMRS = 6
RE_PDCCH = 7
RE_PDCCH_DMRS = 8
RE_RESERVED = 9


def slot_numbers(cell, index):
    """System frame and slot number of the cell's slot index."""
    absolute = cell.get("start_frame", 0) * SLOTS_PER_FRAME + cell.get("start_slot", 0) + index
    return (absolute // SLOTS_PER_FRAME) % 1024, absolute % SLOTS_PER_FRAME, absolute


def ssb_in_slot(ssb, absolute_slot):
    """SSB indices (L = 4, case A) that start in this slot, with their first symbol."""
    half_frame = ssb.get("half_frame", 0)
    period = ssb.get("period_slots", 20)
    found = []
    for index in ssb.get("indices", [0]):
        first_slot = 5 * half_frame + index // 2
        if (absolute_slot - first_slot) % period == 0:
            found.append((index, 2 if index % 2 == 0 else 8))
    return found


def place_ssb(grid, kinds, cell_id, ssb, index, first_symbol, rng, bits_out=None):
    """PSS, SSS, PBCH and PBCH DMRS of one SSB on port 0 (3GPP TS 38.211, 7.4.3.1)."""
    base = ssb.get("first_subcarrier", SSB_SEARCH_FIRST)
    half_frame = ssb.get("half_frame", 0)
    power = 10.0 ** (ssb.get("power_db", 0.0) / 20.0)
    ssb_symbols = first_symbol + np.arange(4)
    grid[0, ssb_symbols, base:base + SSB_SUBCARRIERS] = 0
    kinds[ssb_symbols, base:base + SSB_SUBCARRIERS] = RE_RESERVED

    # PSS and SSS
    centre = base + 56 + np.arange(127)
    grid[0, first_symbol, centre] = power * nr.pss(cell_id)
    kinds[first_symbol, centre] = RE_PSS
    grid[0, first_symbol + 2, centre] = power * nr.sss(cell_id)
    kinds[first_symbol + 2, centre] = RE_SSS

    # PBCH DMRS and data, symbols 1 to 3 of the block
    shift = cell_id % 4
    full = np.arange(SSB_SUBCARRIERS)
    edges = np.concatenate([np.arange(48), np.arange(192, 240)])
    dmrs = nr.pbch_dmrs(cell_id, index + 4 * half_frame)
    used = 0
    for offset, span in ((1, full), (2, edges), (3, full)):
        symbol = first_symbol + offset
        pilots = span[span % 4 == shift]
        data = span[span % 4 != shift]
        grid[0, symbol, base + pilots] = power * dmrs[used:used + pilots.size]
        kinds[symbol, base + pilots] = RE_PBCH_DMRS
        used += pilots.size
        bits, values = nr.random_qam(rng, data.size, "QPSK")
        grid[0, symbol, base + data] = power * values
        kinds[symbol, base + data] = RE_PBCH
        if bits_out is not None:
            bits_out.append((0, symbol, base + data, bits))


def dmrs_amplitude(dmrs):
    boost = dmrs.get("power_db")
    if boost is None:
        boost = -nr.DMRS_EPRE_RATIO_DB[dmrs.get("cdm_groups_without_data", 2)]
    return 10.0 ** (boost / 20.0)


def dmrs_symbols(dmrs):
    """Every DMRS symbol as (symbol, l') from the first symbols and the length."""
    length = dmrs.get("length", 1)
    return [(first + extra, extra) for first in dmrs.get("symbols", [2]) for extra in range(length)]


def place_pdsch(grid, kinds, pdsch, slot, crb_offset, rng, bits_out):
    dmrs = pdsch.get("dmrs", {})
    config_type = dmrs.get("type", 1)
    layers = pdsch.get("layers", 1)
    ports = dmrs.get("ports", list(range(layers)))
    if len(ports) != layers:
        raise ValueError("one DMRS port per layer")
    modulation = pdsch.get("modulation", "QPSK")
    rb_start = pdsch.get("rb_start", 0)
    rb_count = pdsch.get("rb_count", 25)
    first = pdsch.get("start_symbol", 0)
    symbols = range(first, first + pdsch.get("symbols", 14))
    scrambling_id = dmrs.get("scrambling_id", 0)
    n_scid = dmrs.get("n_scid", 0)
    amplitude = dmrs_amplitude(dmrs)
    low = rb_start * SUBCARRIERS_PER_RB
    high = (rb_start + rb_count) * SUBCARRIERS_PER_RB
    pilot_symbols = dict(dmrs_symbols(dmrs))

    # Keep the REs of CDM groups without data empty on DMRS symbols
    blocked = np.concatenate([
        nr.pdsch_dmrs_group_subcarriers(config_type, group, rb_start, rb_count)
        for group in range(dmrs.get("cdm_groups_without_data", 2))])

    for symbol in symbols:
        # Skip every RB that already holds an SSB or PDCCH RE
        taken = (kinds[symbol] != RE_EMPTY).reshape(-1, SUBCARRIERS_PER_RB).any(axis=1)
        free = np.repeat(~taken, SUBCARRIERS_PER_RB)
        free[:low] = False
        free[high:] = False
        if symbol in pilot_symbols:
            usable = free.copy()
            free[blocked] = False
            for layer, port in enumerate(ports):
                subcarriers, values = nr.pdsch_dmrs_res(
                    config_type, port, slot, symbol, pilot_symbols[symbol], rb_start, rb_count,
                    crb_offset, scrambling_id, n_scid, amplitude)
                keep = usable[subcarriers]
                grid[layer, symbol, subcarriers[keep]] = values[keep]
                kinds[symbol, subcarriers[keep]] = RE_DMRS
        data = np.flatnonzero(free)
        for layer in range(layers):
            bits, values = nr.random_qam(rng, data.size, modulation)
            grid[layer, symbol, data] = values
            bits_out.append((layer, symbol, data, bits))
        kinds[symbol, data] = RE_DATA


def place_pdcch(grid, kinds, pdcch, slot, crb_offset, rng, bits_out):
    first = pdcch.get("start_symbol", 0)
    rb_start = pdcch.get("rb_start", 0)
    rb_count = pdcch.get("rb_count", 24)
    scrambling_id = pdcch.get("scrambling_id", 0)
    for symbol in range(first, first + pdcch.get("symbols", 1)):
        span = np.arange(rb_start * SUBCARRIERS_PER_RB, (rb_start + rb_count) * SUBCARRIERS_PER_RB)
        subcarriers, values = nr.pdcch_dmrs_res(slot, symbol, rb_start, rb_count, crb_offset,
                                                scrambling_id, pdcch.get("coreset_first_rb"))
        data = np.setdiff1d(span, subcarriers)
        grid[0, symbol, subcarriers] = values
        kinds[symbol, subcarriers] = RE_PDCCH_DMRS
        bits, values = nr.random_qam(rng, data.size, "QPSK")
        grid[0, symbol, data] = values
        kinds[symbol, data] = RE_PDCCH
        bits_out.append((0, symbol, data, bits))


def build_slot(cell, carrier, index, rng):
    """Grid (ports, 14, subcarriers), RE kinds (14, subcarriers) and data bits of one slot."""
    subcarriers = carrier.get("n_rb", 25) * SUBCARRIERS_PER_RB
    crb_offset = carrier.get("crb_offset", 0)
    ports = cell.get("ports", 2)
    frame, slot, absolute = slot_numbers(cell, index)
    grid = np.zeros((ports, SYMBOLS_PER_SLOT, subcarriers), dtype=complex)
    kinds = np.zeros((SYMBOLS_PER_SLOT, subcarriers), dtype=np.uint8)
    bits = []
    ssbs = []

    # SSB first, so that shared channels map around it
    if "ssb" in cell:
        for ssb_index, first_symbol in ssb_in_slot(cell["ssb"], absolute):
            place_ssb(grid, kinds, cell["cell_id"], cell["ssb"], ssb_index, first_symbol, rng, bits)
            ssbs.append({"index": ssb_index, "first_symbol": first_symbol})

    # Control and shared channels named for this slot
    for pdcch in cell.get("pdcch", []):
        if pdcch.get("slot_index", 0) == index:
            place_pdcch(grid, kinds, pdcch, slot, crb_offset, rng, bits)
    for pdsch in cell.get("pdsch", []):
        if pdsch.get("slot_index", 0) == index:
            place_pdsch(grid, kinds, pdsch, slot, crb_offset, rng, bits)

    return {"grid": grid, "kinds": kinds, "bits": bits, "frame": frame, "slot": slot,
            "ssb": ssbs}


def mean_re_energy(grid, kinds):
    """Energy per occupied RE, summed over ports."""
    occupied = (kinds != RE_EMPTY) & (kinds != RE_RESERVED)
    if not occupied.any():
        return 0.0
    return float(np.sum(np.abs(grid[:, occupied]) ** 2) / np.count_nonzero(occupied))
