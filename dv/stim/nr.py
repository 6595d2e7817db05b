# NR sequences and mapping

import functools
import importlib.metadata
import os

import numpy as np
import py3gpp

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
GOLD_CACHE = os.environ.get("SNP_STIM_CACHE", os.path.join(ROOT, "build", "stim_cache"))

SYMBOLS_PER_SLOT = 14
SLOTS_PER_FRAME = 10
SUBCARRIERS_PER_RB = 12

BITS_PER_SYMBOL = {"QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}

# Port tables from 3GPP TS 38.211, 7.4.1.1.2 (Tables 7.4.1.1.2-1 and -2):
# port offset -> (CDM group, delta, w_f(0), w_f(1), w_t(0), w_t(1))
DMRS_PORTS_TYPE1 = {
    0: (0, 0, 1, 1, 1, 1),
    1: (0, 0, 1, -1, 1, 1),
    2: (1, 1, 1, 1, 1, 1),
    3: (1, 1, 1, -1, 1, 1),
    4: (0, 0, 1, 1, 1, -1),
    5: (0, 0, 1, -1, 1, -1),
    6: (1, 1, 1, 1, 1, -1),
    7: (1, 1, 1, -1, 1, -1),
}
DMRS_PORTS_TYPE2 = {
    0: (0, 0, 1, 1, 1, 1),
    1: (0, 0, 1, -1, 1, 1),
    2: (1, 2, 1, 1, 1, 1),
    3: (1, 2, 1, -1, 1, 1),
    4: (2, 4, 1, 1, 1, 1),
    5: (2, 4, 1, -1, 1, 1),
    6: (0, 0, 1, 1, 1, -1),
    7: (0, 0, 1, -1, 1, -1),
    8: (1, 2, 1, 1, 1, -1),
    9: (1, 2, 1, -1, 1, -1),
    10: (2, 4, 1, 1, 1, -1),
    11: (2, 4, 1, -1, 1, -1),
}

# PDSCH to DMRS EPRE ratio in dB by CDM groups without data, from
# 3GPP TS 38.214, 4.1 (Table 4.1-1)
DMRS_EPRE_RATIO_DB = {1: 0.0, 2: -3.0, 3: -4.77}


def dmrs_port_table(config_type):
    if config_type == 1:
        return DMRS_PORTS_TYPE1
    if config_type == 2:
        return DMRS_PORTS_TYPE2
    raise ValueError(f"DMRS configuration type {config_type}")


# Gold sequence, 3GPP TS 38.211, 5.2.1
@functools.lru_cache(maxsize=4096)
def _gold_cached(c_init, length):
    bits = _gold_stored(c_init, length)
    bits.flags.writeable = False
    return bits


# Keep each sequence on disk under its c_init, so later processes skip py3gpp's slow
# generator. A stored sequence serves every shorter request, since a shorter Gold
# sequence is a prefix of a longer one.
def _gold_stored(c_init, length):
    if not GOLD_CACHE:
        return py3gpp.nrPRBS(c_init, length).astype(np.uint8)
    folder = os.path.join(GOLD_CACHE, "gold-py3gpp-" + importlib.metadata.version("py3gpp"))
    path = os.path.join(folder, f"{c_init:08x}.npy")
    try:
        stored = np.load(path)
        if stored.dtype == np.uint8 and stored.ndim == 1 and len(stored) >= length:
            return stored[:length].copy()
    except (OSError, ValueError):
        pass
    bits = py3gpp.nrPRBS(c_init, length).astype(np.uint8)

    # Replace the file in one step, because other test processes read it meanwhile
    os.makedirs(folder, exist_ok=True)
    temporary = f"{path}.{os.getpid()}.tmp"
    with open(temporary, "wb") as handle:
        np.save(handle, bits)
    os.replace(temporary, path)
    return bits


def gold(c_init, length):
    return _gold_cached(int(c_init) % (1 << 31), int(length)).copy()


# Modulation mapper, 3GPP TS 38.211, 5.1
def qam_map(bits, modulation):
    order = BITS_PER_SYMBOL[modulation]
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, order)
    axis = order // 2

    # Evaluate the nested form (1-2b0)(2^(m-1) - (1-2b2)(2^(m-2) - ...)) per axis
    def axis_level(first):
        level = np.ones(bits.shape[0], dtype=np.int64)
        for depth in range(axis - 1, 0, -1):
            level = (1 << (axis - depth)) - (1 - 2 * bits[:, first + 2 * depth]) * level
        return (1 - 2 * bits[:, first]) * level

    real = axis_level(0)
    imag = axis_level(1)
    norm = {"QPSK": 2.0, "16QAM": 10.0, "64QAM": 42.0, "256QAM": 170.0}[modulation]
    return (real + 1j * imag) / np.sqrt(norm)


def random_qam(rng, count, modulation):
    bits = rng.integers(0, 2, size=count * BITS_PER_SYMBOL[modulation], dtype=np.uint8)
    return bits, qam_map(bits, modulation)


def qpsk_from_gold(c_init, length):
    bits = gold(c_init, 2 * length)
    return qam_map(bits, "QPSK")


# Synchronization signals, 3GPP TS 38.211, 7.4.2
def pss(cell_id):
    return np.asarray(py3gpp.nrPSS(cell_id), dtype=float)


def sss(cell_id):
    return np.asarray(py3gpp.nrSSS(cell_id), dtype=float)


@functools.lru_cache(maxsize=1024)
def _pbch_dmrs_cached(cell_id, ibar_ssb):
    values = np.asarray(py3gpp.nrPBCHDMRS(cell_id, ibar_ssb), dtype=complex)
    values.flags.writeable = False
    return values


def pbch_dmrs(cell_id, ibar_ssb):
    return _pbch_dmrs_cached(int(cell_id), int(ibar_ssb)).copy()


# PBCH DMRS, 3GPP TS 38.211, 7.4.1.4.1 (own form, cross-check only)
def pbch_dmrs_cinit(cell_id, ibar_ssb):
    return ((1 << 11) * (ibar_ssb + 1) * (cell_id // 4 + 1)
            + (1 << 6) * (ibar_ssb + 1) + (cell_id % 4))


def pbch_dmrs_formula(cell_id, ibar_ssb):
    return qpsk_from_gold(pbch_dmrs_cinit(cell_id, ibar_ssb), 144)


# PDSCH DMRS, 3GPP TS 38.211, 7.4.1.1.1 (no dmrs-Downlink-r16, so lambda-bar is 0)
def pdsch_dmrs_cinit(slot, symbol, scrambling_id, n_scid):
    return ((1 << 17) * (SYMBOLS_PER_SLOT * slot + symbol + 1) * (2 * scrambling_id + 1)
            + 2 * scrambling_id + n_scid) % (1 << 31)


def pdsch_dmrs_res(config_type, port, slot, symbol, symbol_index, rb_start, rb_count,
                   crb_offset, scrambling_id, n_scid, amplitude=1.0):
    """DMRS REs of one port on one symbol.

    Returns carrier subcarrier indices and values. symbol_index is l' (0 or 1
    for double-symbol DMRS). rb_start is carrier-relative, and the sequence
    is referenced to subcarrier 0 of CRB 0, crb_offset RBs below the carrier.
    """
    group, delta, wf0, wf1, wt0, wt1 = dmrs_port_table(config_type)[port]
    per_rb = 6 if config_type == 1 else 4
    crb_end = crb_offset + rb_start + rb_count
    reference = qpsk_from_gold(pdsch_dmrs_cinit(slot, symbol, scrambling_id, n_scid),
                               per_rb * crb_end)

    # Index pairs n, k' over the allocated CRBs
    crbs = crb_offset + rb_start + np.arange(rb_count)
    pairs_per_rb = per_rb // 2
    n = (crbs[:, None] * pairs_per_rb + np.arange(pairs_per_rb)[None, :]).reshape(-1)
    n = np.repeat(n, 2)
    kprime = np.tile(np.array([0, 1]), n.size // 2)
    if config_type == 1:
        k_crb = 4 * n + 2 * kprime + delta
    else:
        k_crb = 6 * n + kprime + delta
    sequence_index = 2 * n + kprime

    wf = np.where(kprime == 0, wf0, wf1)
    wt = wt0 if symbol_index == 0 else wt1
    values = amplitude * wf * wt * reference[sequence_index]
    subcarriers = k_crb - SUBCARRIERS_PER_RB * crb_offset
    return subcarriers, values


def pdsch_dmrs_group_subcarriers(config_type, group, rb_start, rb_count):
    """Carrier subcarriers of one CDM group over an RB range."""
    if config_type == 1:
        within = np.arange(0, 12, 2) + group
    else:
        within = np.concatenate([np.arange(2) + 2 * group, np.arange(2) + 2 * group + 6])
    rbs = rb_start + np.arange(rb_count)
    return (rbs[:, None] * SUBCARRIERS_PER_RB + within[None, :]).reshape(-1)


# PDCCH DMRS, 3GPP TS 38.211, 7.4.1.3
def pdcch_dmrs_cinit(slot, symbol, scrambling_id):
    return ((1 << 17) * (SYMBOLS_PER_SLOT * slot + symbol + 1) * (2 * scrambling_id + 1)
            + 2 * scrambling_id) % (1 << 31)


def pdcch_dmrs_res(slot, symbol, rb_start, rb_count, crb_offset, scrambling_id,
                   coreset_first_rb=None):
    """PDCCH DMRS on every fourth subcarrier, offset 1.

    The sequence is counted from CRB 0 unless coreset_first_rb names the
    first carrier RB of a CORESET configured by the PBCH.
    """
    rbs = rb_start + np.arange(rb_count)
    if coreset_first_rb is None:
        counted = rbs + crb_offset
    else:
        counted = rbs - coreset_first_rb
    reference = qpsk_from_gold(pdcch_dmrs_cinit(slot, symbol, scrambling_id),
                               3 * (int(counted[-1]) + 1))
    kprime = np.tile(np.arange(3), rb_count)
    subcarriers = SUBCARRIERS_PER_RB * np.repeat(rbs, 3) + 4 * kprime + 1
    values = reference[3 * np.repeat(counted, 3) + kprime]
    return subcarriers, values
