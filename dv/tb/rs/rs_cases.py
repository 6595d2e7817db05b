#!/usr/bin/env python3
"""Write snp_rs test cases with expected RE streams from py3gpp.

Each case names a descriptor, a symbol and the cell configuration, and lists
the REs that the DMRS or the data channel must stream, in order. Reference
bits come from py3gpp (nrPRBS, nrPBCHDMRS) through the project's stimulus
package, and the RE sets from the mapping rules of 3GPP TS 38.211, 7.4.1.
"""
import argparse
import os
import sys

import numpy as np
import py3gpp
from py3gpp.nrPDSCHDMRS import PDSCHDMRScinit

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, ROOT)
from dv.stim import nr  # noqa: E402

JOB_SSB = 1
JOB_PDCCH = 2
JOB_PDSCH = 3
SSB_RBS = 20
SSB_SUBCARRIERS = 240


def pack(fields):
    """Descriptor words from a field dictionary (doc/interface.rst layout)."""
    words = [0] * 6
    words[0] = (fields["type"] | fields.get("layers", 0) << 10 |
                fields["start"] << 18 | fields["num"] << 22)
    words[3] = (fields.get("frame", 0) | fields.get("slot", 0) << 10 | fields["rb_start"] << 14 |
                fields["rb_num"] << 19 | fields.get("dmrs_type", 0) << 24 |
                fields.get("double", 0) << 25 | fields.get("nodata", 1) << 26 |
                fields.get("port", 0) << 28)
    words[4] = fields.get("nid", 0) | fields.get("nscid", 0) << 16 | fields.get("pos", 0) << 17
    words[5] = (fields.get("ssb_index", 0) << 14 | fields.get("half_frame", 0) << 17 |
                fields.get("k_ssb", 0) << 18)
    return words


def bits_from_qpsk(values):
    values = np.asarray(values)
    return (values.real < 0).astype(int) | ((values.imag < 0).astype(int) << 1)


# Random descriptors that pass the PUSH checks
def random_rbs(rng):
    rb_num = int(rng.integers(1, 26))
    rb_start = int(rng.integers(0, 26 - rb_num))
    return rb_start, rb_num


def random_pdsch(rng, dmrs_type=None):
    config = int(rng.integers(1, 3)) if dmrs_type is None else dmrs_type
    double = int(rng.integers(0, 2))
    layers = int(rng.integers(0, 2))
    limit = (3 if not double else 7) if config == 1 else (5 if not double else 11)
    while True:
        port = int(rng.integers(0, limit + 1))
        if not layers or (port % 2 == 0 and port + 1 <= limit):
            break
    group = nr.dmrs_port_table(config)[port][0]
    nodata = int(rng.integers(group + 1, (2 if config == 1 else 3) + 1))
    while True:
        start = int(rng.integers(0, 14))
        num = int(rng.integers(1, 15 - start))
        job = set(range(start, start + num))
        pos = 0
        for sym in range(start, start + num):
            paired = sym > 0 and (pos >> (sym - 1)) & 1
            if rng.random() < 0.3 and (not double or (sym + 1 in job and not paired)):
                pos |= 1 << sym
        if pos:
            break
    rb_start, rb_num = random_rbs(rng)
    return dict(type=JOB_PDSCH, layers=layers, start=start, num=num, slot=int(rng.integers(0, 10)),
                frame=int(rng.integers(0, 1024)), rb_start=rb_start, rb_num=rb_num,
                dmrs_type=config - 1, double=double, nodata=nodata, port=port,
                nid=int(rng.integers(0, 65536)), nscid=int(rng.integers(0, 2)), pos=pos)


def random_pdcch(rng):
    start = int(rng.integers(0, 14))
    num = int(rng.integers(1, min(3, 14 - start) + 1))
    rb_start, rb_num = random_rbs(rng)
    return dict(type=JOB_PDCCH, start=start, num=num, slot=int(rng.integers(0, 10)),
                rb_start=rb_start, rb_num=rb_num, nid=int(rng.integers(0, 65536)),
                nscid=int(rng.integers(0, 2)), port=int(rng.integers(0, 16)))


def random_ssb(rng):
    fields = dict(type=JOB_SSB, start=int(rng.integers(0, 11)), num=4,
                  rb_start=int(rng.integers(0, 6)), rb_num=SSB_RBS,
                  ssb_index=int(rng.integers(0, 8)), half_frame=int(rng.integers(0, 2)))
    # Keep 12 RB_START + K_SSB within 60, as PUSH requires
    fields["k_ssb"] = int(rng.integers(0, 12)) if fields["rb_start"] < 5 else 0
    return fields


def ssb_first(fields):
    return 12 * fields["rb_start"] + fields.get("k_ssb", 0)


def dmrs_symbols(fields):
    """(symbol, second) pairs that snp_chest asks for."""
    out = []
    for sym in range(14):
        if (fields["pos"] >> sym) & 1:
            out.append((sym, 0))
            if fields["double"]:
                out.append((sym + 1, 1))
    return out


# Expected DMRS streams
def pdsch_dmrs(fields, sym, second, crb_offset):
    config = fields["dmrs_type"] + 1
    group = nr.dmrs_port_table(config)[fields["port"]][0]
    base_port = [p for p, row in nr.dmrs_port_table(config).items() if row[0] == group][0]
    delta = nr.dmrs_port_table(config)[base_port][1]
    subcarriers, values = nr.pdsch_dmrs_res(config, base_port, fields["slot"], sym, 0,
                                            fields["rb_start"], fields["rb_num"], crb_offset,
                                            fields["nid"], fields["nscid"])
    k_crb = subcarriers + 12 * crb_offset - delta
    kprime = (k_crb // 2) % 2 if config == 1 else k_crb % 6
    return list(zip(subcarriers.tolist(), bits_from_qpsk(values).tolist(), kprime.tolist()))


def pdcch_dmrs(fields, sym, crb_offset):
    subcarriers, values = nr.pdcch_dmrs_res(fields["slot"], sym, fields["rb_start"],
                                            fields["rb_num"], crb_offset, fields["nid"])
    return [(int(k), int(b), 0) for k, b in zip(subcarriers, bits_from_qpsk(values))]


def ibar(fields):
    return (fields["ssb_index"] & 3) + 4 * fields["half_frame"]


def pbch_dmrs(fields, sym, cell):
    relative = sym - fields["start"]
    if relative not in (1, 2, 3):
        return []
    values = np.asarray(py3gpp.nrPBCHDMRS(cell, ibar(fields)))
    k, l = py3gpp.nrPBCHDMRSIndices(cell, style="python")
    bits = bits_from_qpsk(values)
    first = ssb_first(fields)
    return [(first + int(k[m]), int(bits[m]), 0) for m in range(len(k)) if l[m] == relative]


def expected_dmrs(fields, sym, second, cell, crb_offset):
    if fields["type"] == JOB_PDSCH:
        return pdsch_dmrs(fields, sym, second, crb_offset)
    if fields["type"] == JOB_PDCCH:
        return pdcch_dmrs(fields, sym, crb_offset)
    return pbch_dmrs(fields, sym, cell)


# Expected data streams
def expected_data(fields, sym, cell):
    if fields["type"] == JOB_SSB:
        relative = sym - fields["start"]
        if relative not in (1, 2, 3):
            return []
        indices = np.asarray(py3gpp.nrPBCHIndices(cell))
        chosen = indices[indices // SSB_SUBCARRIERS == relative] % SSB_SUBCARRIERS
        return sorted((ssb_first(fields) + chosen).tolist())
    if not fields["start"] <= sym < fields["start"] + fields["num"]:
        return []
    rbs = range(fields["rb_start"], fields["rb_start"] + fields["rb_num"])
    every = [12 * rb + j for rb in rbs for j in range(12)]
    if fields["type"] == JOB_PDCCH:
        return [k for k in every if k % 4 != 1]
    dmrs = fields["pos"] | ((fields["pos"] << 1) if fields["double"] else 0)
    if not (dmrs >> sym) & 1:
        return every
    taken = set()
    for group in range(fields["nodata"]):
        taken |= set(nr.pdsch_dmrs_group_subcarriers(fields["dmrs_type"] + 1, group,
                                                     fields["rb_start"], fields["rb_num"]).tolist())
    return [k for k in every if k not in taken]


# Case writers
def check_gold(fields, sym, crb_offset, res):
    """Compare the PDSCH bits with nrPRBS under py3gpp's own c_init."""
    per_rb = 6 if fields["dmrs_type"] == 0 else 4
    first = per_rb * (crb_offset + fields["rb_start"])
    c_init = PDSCHDMRScinit(14, fields["slot"], sym, fields["nid"], fields["nscid"])
    bits = py3gpp.nrPRBS(int(c_init) % (1 << 31), 2 * (first + len(res))).astype(int)
    for index, (_, ref, _) in enumerate(res):
        m = first + index
        if ref != bits[2 * m] | bits[2 * m + 1] << 1:
            raise SystemExit(f"rs_cases: stimulus package and nrPRBS disagree at m = {m}")


def write_dmrs(out, fields, sym, second, cell, crb_offset, gold=False):
    res = expected_dmrs(fields, sym, second, cell, crb_offset)
    if gold and fields["type"] == JOB_PDSCH:
        check_gold(fields, sym, crb_offset, res)
    out.append(f"dmrs {' '.join(str(w) for w in pack(fields))} {sym} {second} {len(res)}")
    out += [f"{k} {b} {p}" for k, b, p in res]
    return len(res)


def write_data(out, fields, sym, cell):
    res = expected_data(fields, sym, cell)
    out.append(f"data {' '.join(str(w) for w in pack(fields))} {sym} {len(res)}")
    out += [str(k) for k in res]
    return len(res)


def make_job(rng, kinds):
    kind = kinds[int(rng.integers(0, len(kinds)))]
    if kind == "type1":
        return random_pdsch(rng, 1)
    if kind == "type2":
        return random_pdsch(rng, 2)
    if kind == "pdcch":
        return random_pdcch(rng)
    return random_ssb(rng)


def job_dmrs_requests(fields):
    if fields["type"] == JOB_PDSCH:
        return dmrs_symbols(fields)
    if fields["type"] == JOB_PDCCH:
        return [(sym, 0) for sym in range(fields["start"], fields["start"] + fields["num"])]
    return [(fields["start"] + s, 0) for s in (1, 2, 3)]


def job_data_requests(rng, fields):
    if fields["type"] == JOB_SSB:
        return list(range(fields["start"], fields["start"] + 4))
    syms = list(range(fields["start"], fields["start"] + fields["num"]))
    # Ask for one symbol outside the job now and then, which must come back empty
    if rng.random() < 0.1:
        syms.append(int(rng.integers(0, 14)))
    return syms


TESTS = {
    "type1": (["type1"], 6, 8),
    "type2": (["type2"], 6, 8),
    "pdcch": (["pdcch"], 6, 12),
    "pbch": (["ssb"], 8, 10),
    "mixed": (["type1", "type2", "pdcch", "ssb"], 8, 8),
    "gold": (["type1", "type2", "pdcch"], 12, 4),
    "reset": (["type1", "type2", "pdcch"], 6, 6),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    kinds, batches, jobs_per_batch = TESTS[options.test]
    rng = np.random.default_rng(options.seed)
    lines = []
    dmrs_res = data_res = cases = 0
    for batch in range(batches):
        cell = int(rng.integers(0, 1008))
        if options.test == "gold" or rng.random() < 0.2:
            crb_offset = int(rng.choice([0, 511, int(rng.integers(0, 512))]))
        else:
            crb_offset = int(rng.integers(0, 512))
        lines.append(f"batch {cell} {crb_offset}")
        for _ in range(jobs_per_batch):
            fields = make_job(rng, kinds)
            if options.test == "gold":
                fields["rb_start"], fields["rb_num"] = 0, 25
            for sym, second in job_dmrs_requests(fields):
                dmrs_res += write_dmrs(lines, fields, sym, second, cell, crb_offset,
                                       options.test == "gold")
                cases += 1
            if options.test != "gold":
                for sym in job_data_requests(rng, fields):
                    data_res += write_data(lines, fields, sym, cell)
                    cases += 1
    lines.append("end")
    with open(options.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"rs_cases: {options.test}, seed {options.seed}, {batches} batches, {cases} requests, "
          f"{dmrs_res} DMRS REs, {data_res} data REs into {options.out}")


if __name__ == "__main__":
    main()
