# Random job lists on a fixed seed

import numpy as np

from .nr import SYMBOLS_PER_SLOT

MODULATIONS = ("QPSK", "16QAM", "64QAM", "256QAM")


def port_group(config_type, port):
    """CDM group of a DMRS port (offset from 1000)."""
    return (port // 2) % (2 if config_type == 1 else 3)


def dmrs_positions(rng, first, last, double):
    """First DMRS symbol plus up to three more, at least three symbols apart."""
    length = 2 if double else 1
    positions = [first]
    limit = 2 if double else 4
    while len(positions) < limit:
        low = positions[-1] + max(3, length + 1)
        if low + length - 1 > last:
            break
        if rng.random() < 0.35:
            break
        positions.append(int(rng.integers(low, min(low + 4, last - length + 2))))
    return positions


def spread_dmrs(rng, first, last, counts):
    """Single DMRS symbols anywhere in the job, as many as counts allows."""
    symbols = last - first + 1
    count = int(rng.integers(min(counts[0], symbols), min(counts[1], symbols) + 1))
    return sorted(int(symbol) for symbol in rng.choice(np.arange(first, last + 1), count, replace=False))


def random_pdsch(rng, slot, start, tag, layers_max, dmrs_counts=None):
    if dmrs_counts:
        shortest = min(dmrs_counts[0], SYMBOLS_PER_SLOT - start)
        symbols = int(rng.integers(shortest, SYMBOLS_PER_SLOT - start + 1))
    else:
        symbols = int(rng.integers(max(1, 4 - start % 4), SYMBOLS_PER_SLOT - start + 1))
    last = start + symbols - 1
    config_type = int(rng.integers(1, 3))
    double = not dmrs_counts and symbols >= 4 and rng.random() < 0.3
    layers = int(rng.integers(1, layers_max + 1))
    port_count = (4 if config_type == 1 else 6) * (2 if double else 1)
    if layers == 2:
        port = 2 * int(rng.integers(0, port_count // 2))
    else:
        port = int(rng.integers(0, port_count))
    groups = 2 if config_type == 1 else 3
    cdm = int(rng.integers(port_group(config_type, port) + 1, groups + 1))
    rb_start = int(rng.integers(0, 25))
    rb_count = int(rng.integers(1, 26 - rb_start))
    return {
        "slot_index": slot, "start_symbol": start, "symbols": symbols,
        "rb_start": rb_start, "rb_count": rb_count,
        "modulation": MODULATIONS[int(rng.integers(0, 4))], "layers": layers,
        "dmrs": {
            "type": config_type,
            "symbols": (spread_dmrs(rng, start, last, dmrs_counts) if dmrs_counts
                        else dmrs_positions(rng, start, last, double)),
            "length": 2 if double else 1, "cdm_groups_without_data": cdm,
            "ports": [port + layer for layer in range(layers)],
            "n_scid": int(rng.integers(0, 2)), "scrambling_id": int(rng.integers(0, 65536)),
        },
        "job": {"tag": tag, "doppler": int(rng.integers(0, 2)),
                "format": int(rng.random() < 0.2)},
    }


def random_pdcch(rng, slot, symbols, tag):
    rb_start = int(rng.integers(0, 25))
    return {
        "slot_index": slot, "start_symbol": 0, "symbols": symbols,
        "rb_start": rb_start, "rb_count": int(rng.integers(1, 26 - rb_start)),
        "scrambling_id": int(rng.integers(0, 65536)), "job": {"tag": tag},
    }


def expand(config):
    """Fill the first cell with random PDCCH and PDSCH jobs, one slot after another."""
    options = config["random"]
    rng = np.random.default_rng(options.get("seed", config.get("seed", 1)))
    cell = config["cells"][0]
    layers_max = min(2, cell.get("ports", 2))
    cell["pdcch"] = []
    cell["pdsch"] = []
    tag = 0
    for slot in range(config.get("slots", 1)):
        start = 0
        if rng.random() < options.get("pdcch_share", 0.5):
            start = int(rng.integers(1, 3))
            cell["pdcch"].append(random_pdcch(rng, slot, start, tag))
            tag += 1
        cell["pdsch"].append(random_pdsch(rng, slot, start, tag, layers_max,
                                          options.get("dmrs_symbols")))
        tag += 1
    return config
