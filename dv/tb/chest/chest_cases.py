#!/usr/bin/env python3
"""Write one snp_chest test case: jobs, grid, DMRS streams and expected estimates."""

import argparse
import os
import sys

import numpy as np
import py3gpp

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
from stim import nr  # noqa: E402

SCALE = 3000.0
SLOT = 3
NID = 77
CRB_OFFSET = 0

# Rotation table and LS scale by CDM groups without data
COS_TABLE = [int(np.floor(16384 * np.cos(2 * np.pi * r / 512) + 0.5)) for r in range(129)]
BOOST_SCALE = {1: 23170, 2: 16384, 3: 13377}
PDCCH_SCALE = 23170
NOISE_MAX = (1 << 24) - 1

# The noise variance must lie within five standard deviations of the AWGN
# power, divided by the square root of the number of estimate symbols that
# the read combines. The case table gives the relative standard deviation of
# one symbol's estimate, measured over 400 noise draws of the same pattern.
NOISE_SIGMAS = 5.0


def descriptor(kind, start, count, rb_start, rb_num, layers, doppler, dmrs_type=0,
               double=0, groups=2, port=0, positions=(), tag=1, ds_ovr=None, snr_ovr=None,
               ssb=None):
    word = [0] * 6
    code = {"pdsch": 3, "pdcch": 2, "ssb": 1}[kind]
    word[0] = (code | (tag << 4) | (layers - 1) << 10 | doppler << 11
               | start << 18 | count << 22)
    if ssb is not None:
        word[5] = ssb["index"] << 14 | ssb["half"] << 17 | ssb["k_ssb"] << 18
    if ds_ovr is not None:
        word[0] |= 1 << 12 | ds_ovr << 13
    if snr_ovr is not None:
        word[0] |= 1 << 15 | snr_ovr << 16
    word[3] = (SLOT << 10 | rb_start << 14 | rb_num << 19 | dmrs_type << 24 | double << 25
               | groups << 26 | port << 28)
    mask = sum(1 << p for p in positions)
    word[4] = NID | mask << 17
    return word


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def align(value, exponent, reference):
    """Exponent alignment of a grid value to E_ref"""
    up = exponent - reference
    if up > 15:
        return 32767 if value > 0 else (-32768 if value < 0 else 0)
    if up > 0:
        return sat(value << up, 16)
    if up < -15:
        return 0
    return rnd(value, -up) if up < 0 else value


def rotation(phase):
    """C(p) and S(p) of exp(+2 pi j p / 512)"""
    r = phase % 128
    quadrant = phase >> 7
    near, far = COS_TABLE[r], COS_TABLE[128 - r]
    return [(near, far), (-far, near), (-near, -far), (far, -near)][quadrant]


def rotated_values(grid_ints, sym, stream, adv):
    """Rotated LS value z per RE and antenna, from the raw reference bits"""
    values = []
    for sc, bits, _ in stream:
        q_re = 1 - 2 * (bits & 1)
        q_im = 1 - 2 * (bits >> 1 & 1)
        cos_value, sin_value = rotation(sc * adv % 512)
        per_ant = []
        for ant in range(2):
            y_re, y_im = grid_ints[sym, sc, ant]
            v_re = q_re * y_re + q_im * y_im
            v_im = q_re * y_im - q_im * y_re
            per_ant.append((rnd(v_re * cos_value - v_im * sin_value, 14),
                            rnd(v_re * sin_value + v_im * cos_value, 14)))
        values.append(per_ant)
    return values


def layer_sums(z, layers, port):
    """Despread k' pairs into [position][stream] sums, None for a missing layer"""
    page = []
    for pair in range(len(z) // 2):
        first, second = z[2 * pair], z[2 * pair + 1]
        sums = []
        for layer in range(2):
            for ant in range(2):
                if layer >= layers:
                    sums.append(None)
                    continue
                sign = -1 if (layer == 1 or port % 2 == 1) else 1
                sums.append(tuple(first[ant][c] + sign * second[ant][c] for c in range(2)))
        page.append(sums)
    return page


def ls_page(job, grid_ints, streams, sym, adv):
    """LS values [position][stream] as (re, im), streams in estimate word order"""
    z = rotated_values(grid_ints, sym, streams[sym], adv)
    if job["kind"] in ("pdcch", "ssb"):
        return [[(sat(rnd(re * PDCCH_SCALE, 15), 16), sat(rnd(im * PDCCH_SCALE, 15), 16))
                 for re, im in per_ant] + [(0, 0), (0, 0)] for per_ant in z]
    scale = BOOST_SCALE[job["groups"]]
    page = layer_sums(z, job["layers"], job["port"])
    if not job["double"]:
        return [[(0, 0) if u is None else tuple(sat(rnd(c * scale, 16), 16) for c in u)
                 for u in sums] for sums in page]

    # Double-symbol pair, the second symbol added with the time weight
    weight = -1 if job["port"] >= (6 if job["type"] else 4) else 1
    z_second = rotated_values(grid_ints, sym + 1, streams[sym + 1], adv)
    page_second = layer_sums(z_second, job["layers"], job["port"])
    result = []
    for sums, sums_second in zip(page, page_second):
        words = []
        for u, u_second in zip(sums, sums_second):
            if u is None:
                words.append((0, 0))
                continue
            first = [sat(rnd(u[c] * scale, 17), 16) for c in range(2)]
            words.append(tuple(sat(first[c] + weight * rnd(u_second[c] * scale, 17), 16)
                               for c in range(2)))
        result.append(words)
    return result


def symbol_noise(job, page, spans=None):
    """Noise variance of one estimate symbol by the residual definition, span by span"""
    single = job["kind"] in ("pdcch", "ssb")
    streams = 2 * (1 if single else job["layers"])
    total = 0
    interior = 0
    edge = False
    for first, count in spans or [(0, len(page))]:
        interior += max(count - 2, 0)
        for i in range(first + 1, first + count - 1):
            for stream in range(streams):
                for c in range(2):
                    residual = (page[i][stream][c]
                                - rnd(page[i - 1][stream][c] + page[i + 1][stream][c], 1))
                    total += residual * residual

        # Two LS positions give one difference residual, weighted by 3/4
        if count == 2:
            edge = True
            for stream in range(streams):
                for c in range(2):
                    residual = page[first][stream][c] - page[first + 1][stream][c]
                    total += residual * residual
    if interior > 0:
        reciprocal = int(np.floor(2 ** 24 / interior + 0.5))
    else:
        reciprocal = 3 << 22 if edge else 0
    power = rnd(total * reciprocal, 24)
    if single:
        res_per_ls, groups = 1, 1
    else:
        res_per_ls, groups = (4 if job["double"] else 2), job["groups"]
    gain = int(np.floor(2 ** 14 * 2 * res_per_ls * groups / (3 * streams) + 0.5))
    return min(rnd(power * gain, 14), NOISE_MAX)


def tracking_values(job, grid_ints, stream, sym, negate):
    """Unrotated LS value per RE and antenna, time-weighted and scaled to 16 bits"""
    values = []
    for sc, bits, _ in stream:
        q_re = 1 - 2 * (bits & 1)
        q_im = 1 - 2 * (bits >> 1 & 1)
        per_ant = []
        for ant in range(2):
            y_re, y_im = (int(x) for x in grid_ints[sym, sc, ant])
            v_re = q_re * y_re + q_im * y_im
            v_im = q_re * y_im - q_im * y_re
            if negate:
                v_re, v_im = -v_re, -v_im
            per_ant.append((sat(rnd(v_re, 2), 16), sat(rnd(v_im, 2), 16)))
        values.append(per_ant)
    return values


def conj_product_sum(first, second):
    """Sum over REs and antennas of conj(first) second"""
    total_re = total_im = 0
    for a_ant, b_ant in zip(first, second):
        for (a_re, a_im), (b_re, b_im) in zip(a_ant, b_ant):
            total_re += a_re * b_re + a_im * b_im
            total_im += a_re * b_im - a_im * b_re
    return total_re, total_im


def tracking_records(job, grid_ints, streams, dmrs_syms, est_syms, noise):
    """Tracking record per DMRS symbol, and the measured SNR class of the job"""
    records = []
    previous = None
    power = count = 0
    snr_class = None
    weight = -1 if job["port"] >= (6 if job["type"] else 4) else 1
    for sym in sorted(dmrs_syms):
        second = job["double"] and sym not in est_syms
        values = tracking_values(job, grid_ints, streams[sym], sym, second and weight < 0)
        per_ant = [[re[ant] for re in values] for ant in range(2)]
        freq = conj_product_sum([a[:-2] for a in per_ant], [a[2:] for a in per_ant])
        if previous is None:
            power, _ = conj_product_sum(per_ant, per_ant)
            count = len(values)
            time, dist, valid = (0, 0), 0, 0
        else:
            total = conj_product_sum(previous[1], per_ant)
            time, dist, valid = (sat(rnd(total[0], 8), 32), sat(rnd(total[1], 8), 32)), \
                sym - previous[0], 1
        sym_noise = 0 if (job["double"] and sym in est_syms) else noise.get(sym, 0)
        if snr_class is None and not (job["double"] and sym in est_syms):
            scaled = count * sym_noise
            snr_class = sum(power >= scaled << shift for shift in (0, 2, 4))
        records.append((0, sym, job["reference"], sat(rnd(freq[0], 8), 32),
                        sat(rnd(freq[1], 8), 32), 6 if job["type"] else 4, time[0], time[1],
                        valid, dist, sym_noise))
        previous = (sym, per_ant)
    return records, snr_class


def stream_words(job, page, rb_start):
    """Inverse FFT input bins of the first estimate symbol, layer 0 in pair words"""
    if job["type"]:
        group = (job["port"] % 6) >> 1
        positions = [12 * rb_start + 6 * i + 2 * group for i in range(len(page))]
    else:
        group = (job["port"] >> 1) % 2
        positions = [12 * rb_start + 4 * i + 1 + group for i in range(len(page))]
    words = {}
    for k, lanes in zip(positions, page):
        (a0_re, a0_im), (a1_re, a1_im) = (tuple(int(c) for c in lane) for lane in lanes[:2])
        word = ((a0_re & 0xFFFF) | (a0_im & 0xFFFF) << 16 | (a1_re & 0xFFFF) << 32
                | (a1_im & 0xFFFF) << 48)
        words[(k - 150) % 512] = word
    return words


def noise_by_rule(job, est_syms, noise, sym):
    """Noise of a read of symbol sym through the time rule, and how many estimates it combines"""
    before = [d for d in est_syms if d <= sym] or [est_syms[0]]
    if job["doppler"] == 0:
        mean = noise[est_syms[0]]
        for index in range(1, len(before)):
            newest = int(np.floor(16384 / (index + 1) + 0.5))
            mean = min(rnd((16384 - newest) * mean + newest * noise[before[index]], 14), NOISE_MAX)
        return mean, len(before)
    if len(before) >= 2 and sym > before[-1]:
        return (noise[before[-1]] + noise[before[-2]] + 1) >> 1, 2
    return noise[before[-1]], 1


def channel(rng, kind, layers, delay, symbols, drift):
    """Observed channel per symbol, subcarrier, layer and antenna, before the window advance."""
    gains = (rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))) / np.sqrt(2)
    if kind == "flat":
        gains = np.array([[1.0, 0.6j], [-0.5, 0.8 + 0.2j]])
    k = np.arange(300)
    h = np.zeros((14, 300, 2, 2), complex)
    for sym in range(14):
        time_phase = np.exp(1j * drift * sym)
        for layer in range(layers):
            for ant in range(2):
                h[sym, :, layer, ant] = (gains[layer, ant] * time_phase
                                         * np.exp(-2j * np.pi * (k - 150) * delay / 512))
    return h


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(7)

    # Case table: jobs, advance, channel delay, drift per symbol, noise, limit in dB
    case = args.case
    adv = 0
    delay = 0.0
    drift = 0.0
    noise = 0.0
    spread = 0.0
    limit = -30.0
    jobs = []
    stall = 0
    rule = "exact"
    extra = []
    scale = SCALE
    exponents = {}
    cfg_ds = cfg_snr = trk_enable = trk_ds = 0
    overrides = {}
    again = False
    ifft_hold = False
    awgn_check = True
    ssb = None
    if case == "flat":
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, 0, 0, 0, 2, 0, (2,)))
        limit = -40.0
    elif case == "delay":
        delay = 4.0
        jobs.append(("pdsch", 0, 2, 12, 3, 20, 1, 0, 0, 0, 1, 2, (2,)))
        limit = -25.0
    elif case in ("leak18", "leak36"):
        adv = 18 if case == "leak18" else 36
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, 0, 0, 0, 2, 0, (2,)))
        limit = -30.0
    elif case in ("type2", "double"):
        delay = 1.0
        if case == "type2":
            jobs.append(("pdsch", 0, 2, 12, 2, 16, 2, 0, 1, 0, 3, 2, (2,)))
        else:
            jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, 0, 0, 1, 2, 4, (2,)))
        limit = -30.0
    elif case in ("rule_avg", "rule_int", "srst"):
        drift = 0.03
        doppler = 0 if case != "rule_int" else 1
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, doppler, 0, 0, 2, 0, (2, 7, 11)))
        rule = "avg" if doppler == 0 else "int"
        limit = -35.0
        if case == "srst":
            # Slow reads, so that they overlap the measurement and the filter
            stall = 1500
            extra.append("srst")
    elif case in ("dead_avg", "dead_int"):
        drift = 0.01
        doppler = 0 if case == "dead_avg" else 1
        jobs.append(("pdcch", 1, 0, 2, 0, 8, 1, doppler, 0, 0, 1, 0, ()))
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, doppler, 0, 0, 2, 0, (2, 7, 11)))
        rule = "avg" if doppler == 0 else "int"
        limit = -30.0
        stall = 3000
    elif case == "late":
        # PDSCH pushed after its PDCCH has finished and symbol 8 is written
        drift = 0.01
        jobs.append(("pdcch", 1, 0, 2, 0, 8, 1, 0, 0, 0, 1, 0, ()))
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, 0, 0, 0, 2, 0, (2, 7, 11)))
        rule = "avg"
        limit = -30.0
        extra.append("late 0 8")
    elif case == "noise_avg":
        noise = 0.05
        spread = 0.084
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, 0, 0, 0, 2, 0, (2, 7, 11)))
        limit = -25.0
    elif case == "noise_int":
        # Odd port with a negative time weight, so both despreading signs are used
        noise = 0.05
        spread = 0.116
        adv = 9
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 1, 1, 0, 1, 2, 5, (2, 9)))
        limit = -25.0
    elif case == "noise_one_rb":
        # Type 2 on one RB has two LS positions, so its residual is their difference
        noise = 0.05
        awgn_check = False
        jobs.append(("pdsch", 0, 0, 14, 7, 1, 2, 0, 1, 0, 2, 0, (2, 11)))
        limit = -20.0
    elif case == "clip":
        # One RB at full scale, so that an antenna 0 RE of (-32768, -32768) meets q = (-1, -1)
        scale = 32768.0
        jobs.append(("pdsch", 0, 1, 10, 10, 1, 1, 0, 0, 1, 2, 0, (1, 7)))
        limit = -30.0
    elif case == "align":
        # Mixed and negative exponents, shifts up and down against E_ref = -1
        scale = 1000.0
        delay = 1.0
        exponents = {2: (-1, -2), 7: (1, -1), 11: (-2, 0)}
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, 0, 0, 0, 2, 0, (2, 7, 11)))
        limit = -30.0
    elif case in ("class_trk", "class_ovr"):
        # Classes from snp_trk, CHEST_CFG and the descriptor overrides
        cfg_ds, cfg_snr, trk_enable, trk_ds = 1, 2, 1, 3
        if case == "class_ovr":
            overrides = {0: (2, 1), 1: (0, 3)}
        jobs.append(("pdcch", 1, 0, 2, 0, 8, 1, 0, 0, 0, 1, 0, ()))
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, 0, 0, 0, 2, 0, (2, 7, 11)))
        rule = "avg"
        limit = -30.0
    elif case in ("snr_low", "snr_mid", "snr_high"):
        # Measured SNR classes 0, 1 and 2, the first estimate a double-symbol pair in snr_mid
        noise = {"snr_low": 0.5, "snr_mid": 0.25, "snr_high": 0.1}[case]
        double = 1 if case == "snr_mid" else 0
        awgn_check = False
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 1, 0, 0, double, 2, 0, (2, 9)))
        limit = 0.0
    elif case in ("ifft_twice", "ifft_hold"):
        # The same slot run twice, the second stream skipped while the first one waits
        again = True
        ifft_hold = case == "ifft_hold"
        delay = 2.0
        jobs.append(("pdsch", 0, 2, 12, 1, 24, 2, 0, 1, 0, 2, 2, (2, 11)))
        limit = -25.0
    elif case == "nodata":
        # A PDSCH without data REs after a PDCCH, so snp_eq ends it on the open flag alone
        jobs.append(("pdcch", 1, 0, 1, 2, 10, 1, 0, 0, 0, 1, 0, ()))
        jobs.append(("pdsch", 0, 1, 1, 0, 1, 2, 0, 1, 0, 3, 2, (1,)))
        limit = -20.0
    elif case == "pdcch_only":
        # A slot without PDSCH, so no tracking record and no LS stream
        cfg_ds, cfg_snr = 2, 1
        jobs.append(("pdcch", 1, 0, 3, 2, 10, 1, 0, 0, 0, 1, 0, ()))
        limit = -30.0
    elif case.startswith("wiener"):
        # Every coefficient set at the largest window advance, classes from the descriptor
        adv = 36
        delay = 1.0
        overrides = {0: (int(case[6]), int(case[7]))}
        jobs.append(("pdsch", 0, 2, 12, 0, 25, 2, 0, 0, 0, 2, 0, (2,)))
        limit = -20.0
    elif case in ("pbch", "pbch_twice"):
        # SSB off the RB grid (K_SSB 6), PBCH DMRS offset 1, window advance 18
        again = case == "pbch_twice"
        adv = 18
        delay = 1.0
        ssb = {"cell": 737, "k_ssb": 6, "index": 3, "half": 1}
        jobs.append(("ssb", 0, 2, 4, 2, 20, 1, 0, 0, 0, 1, 0, ()))
        limit = -30.0
    elif case == "pbch_pdsch":
        # PBCH DMRS offset 3 at the top of the carrier beside a PDSCH of the same slot, with AWGN
        noise = 0.02
        awgn_check = False
        delay = 2.0
        ssb = {"cell": 1003, "k_ssb": 11, "index": 1, "half": 0}
        jobs.append(("pdsch", 1, 0, 14, 0, 4, 1, 0, 0, 0, 2, 0, (2, 9)))
        jobs.append(("ssb", 0, 8, 4, 4, 20, 1, 0, 0, 0, 1, 0, ()))
        rule = "avg"
        limit = -25.0
        stall = 1000
    else:
        raise SystemExit(f"unknown case {case}")

    h = channel(rng, "flat" if case in ("flat", "clip") else "random", 2, delay, 14, drift)
    advance_phase = np.exp(-2j * np.pi * (np.arange(300) - 150) * adv / 512)
    grid = np.zeros((14, 300, 2), complex)
    lines = [f"adv 0 {adv}", f"limit {limit}", f"stall {stall}",
             f"cfg {cfg_ds} {cfg_snr} {trk_enable} {trk_ds}"]
    if ssb is not None:
        lines.append(f"cell {ssb['cell']}")
    if again:
        lines.append("again")
    if ifft_hold:
        lines.append("ifft_hold")
    expected = []
    kept = []
    for (kind, ctx, start, count, rb_start, rb_num, layers, doppler, dmrs_type, double,
         groups, port, positions) in jobs:
        ds_ovr, snr_ovr = overrides.get(ctx, (None, None))
        ssb_job = kind == "ssb"
        word = descriptor(kind, start, count, rb_start, rb_num, layers, doppler, dmrs_type,
                          double, groups, port, positions, ds_ovr=ds_ovr, snr_ovr=snr_ovr,
                          ssb=ssb if ssb_job else None)
        lines.append(f"job {ctx} 0 " + " ".join(f"{w:08x}" for w in word))
        symbols = list(range(start, start + count))
        k_job = np.arange(12 * rb_start, 12 * (rb_start + rb_num))
        first = 12 * rb_start + (ssb["k_ssb"] if ssb_job else 0)
        if ssb_job:
            k_job = first + np.arange(240)
            est_syms = symbols[1:]
        elif kind == "pdcch":
            est_syms = symbols
        else:
            est_syms = [p for p in positions if p in symbols]
        dmrs_syms = est_syms + ([p + 1 for p in est_syms] if double else [])
        amplitude = np.sqrt(groups) if kind == "pdsch" else 1.0
        streams = {}
        reference = max(exponents.get(est_syms[0], (0, 0)))

        # DMRS REs and the stream of raw reference bits
        for sym in sorted(dmrs_syms):
            if ssb_job:
                k_all, l_all = py3gpp.nrPBCHDMRSIndices(ssb["cell"], style="python")
                values = np.asarray(py3gpp.nrPBCHDMRS(ssb["cell"], ssb["index"] % 4 + 4 * ssb["half"]))
                chosen = [m for m in range(len(k_all)) if l_all[m] == sym - start]
                sc = first + np.array([int(k_all[m]) for m in chosen])
                ref = values[chosen]
                kprime = np.zeros(sc.size, int)
                tx = [ref]
            elif kind == "pdcch":
                sc, ref = nr.pdcch_dmrs_res(SLOT, sym, rb_start, rb_num, CRB_OFFSET, NID)
                kprime = np.zeros(sc.size, int)
                tx = [ref]
            else:
                table = nr.dmrs_port_table(dmrs_type + 1)
                group = table[port][0]
                base_port = [p for p, v in table.items() if v[0] == group][0]
                sc, ref = nr.pdsch_dmrs_res(dmrs_type + 1, base_port, SLOT, sym, 0, rb_start,
                                            rb_num, CRB_OFFSET, NID, 0)
                kprime = np.arange(sc.size) % 2
                tx = []
                second = 1 if (double and sym - 1 in est_syms) else 0
                for layer in range(layers):
                    _, values = nr.pdsch_dmrs_res(dmrs_type + 1, port + layer, SLOT, sym, second,
                                                  rb_start, rb_num, CRB_OFFSET, NID, 0, amplitude)
                    tx.append(values)
            ref = ref * np.sqrt(2)
            bits0 = (ref.real < 0).astype(int)
            bits1 = (ref.imag < 0).astype(int)
            code = {"pdsch": 3, "pdcch": 2, "ssb": 1}[kind]
            lines.append(f"rs {code} {sym} {sc.size}")
            streams[sym] = []
            for index in range(sc.size):
                bits = bits0[index] | bits1[index] << 1
                lines.append(f"{sc[index]} {bits} {kprime[index]}")
                streams[sym].append((int(sc[index]), int(bits), int(kprime[index])))
            for ant in range(2):
                total = np.zeros(sc.size, complex)
                for layer, values in enumerate(tx):
                    total += h[sym, sc, layer, ant] * advance_phase[sc] * values
                grid[sym, sc, ant] = total

        # Expected estimates of the data symbols through the time rule
        for sym in symbols:
            before = [d for d in est_syms if d <= sym] or [est_syms[0]]
            if ssb_job and sym == start:
                continue
            if ssb_job:
                target = h[sym]
            elif rule == "avg":
                target = np.mean([h[d] for d in before], axis=0)
            elif rule == "int" and len(before) >= 2 and sym > before[-1]:
                new, old = before[-1], before[-2]
                weight = (sym - new) / (new - old)
                target = (1 + weight) * h[new] - weight * h[old]
            elif rule == "exact":
                target = h[sym]
            else:
                target = h[before[-1]]
            target = target * advance_phase[:, None, None] * scale * 2.0 ** -reference
            for k in k_job:
                if ssb_job and sym - start == 2 and 48 <= k - first < 192:
                    continue
                values = []
                for layer in range(2):
                    for ant in range(2):
                        value = target[k, layer, ant] if layer < layers else 0
                        values += [int(round(value.real)), int(round(value.imag))]
                expected.append(f"exp {ctx} {sym} {k} " + " ".join(map(str, values)))
        kept.append(({"kind": kind, "ctx": ctx, "layers": layers,
                      "doppler": 1 if ssb_job else doppler, "start": start,
                      "double": double, "groups": groups, "port": port, "type": dmrs_type,
                      "reference": reference, "rb_start": rb_start, "ds_ovr": ds_ovr,
                      "snr_ovr": snr_ovr},
                     symbols, est_syms, streams, dmrs_syms))

    lines += extra

    # Quantize the grid with each symbol's exponents
    noise_values = noise * (rng.normal(size=grid.shape) + 1j * rng.normal(size=grid.shape))
    grid_ints = np.zeros((14, 300, 2, 2), dtype=np.int64)
    for sym in range(14):
        sym_exp = exponents.get(sym, (0, 0))
        lines.append(f"exp_grid 0 {sym} {sym_exp[0]} {sym_exp[1]}")
        quantized = np.round((grid[sym] + noise_values[sym]) * scale
                             * 2.0 ** -np.array(sym_exp)[None, :])
        if exponents and np.abs(np.concatenate([quantized.real, quantized.imag])).max() > 32767:
            raise SystemExit(f"chest_cases: {case} clips in symbol {sym}")
        for k in range(300):
            parts = []
            for ant in range(2):
                for part, value in enumerate((quantized[k, ant].real, quantized[k, ant].imag)):
                    clipped = int(np.clip(value, -32768, 32767))
                    grid_ints[sym, k, ant, part] = clipped
                    parts.append(clipped & 0xFFFF)
            if any(parts):
                word = parts[0] | parts[1] << 16 | parts[2] << 32 | parts[3] << 48
                lines.append(f"re 0 {sym} {k} {word:016x}")

    # Noise variance by its definition, and the AWGN power in grid units
    awgn = 2.0 * noise * noise * scale * scale
    streamed = 0
    for job, symbols, est_syms, streams, dmrs_syms in kept:
        aligned = np.zeros_like(grid_ints)
        for sym in range(14):
            for ant in range(2):
                sym_exp = exponents.get(sym, (0, 0))[ant]
                aligned[sym, :, ant] = np.vectorize(align)(grid_ints[sym, :, ant], sym_exp,
                                                           job["reference"])
        per_symbol = {}
        for d in est_syms:
            spans = [(0, 12), (12, 12)] if job["kind"] == "ssb" and d - job["start"] == 2 else None
            per_symbol[d] = symbol_noise(job, ls_page(job, aligned, streams, d, adv), spans)

        # Tracking records, SNR class and the inverse FFT stream of a PDSCH job
        snr_class = cfg_snr
        if job["kind"] == "pdsch":
            final_noise = {(d + 1 if job["double"] else d): per_symbol[d] for d in est_syms}
            records, measured = tracking_records(job, aligned, streams, dmrs_syms, est_syms,
                                                 final_noise)
            for record in records:
                lines.append("trk " + " ".join(str(v) for v in record))
            snr_class = measured
            if streamed == 0:
                first = ls_page(job, aligned, streams, est_syms[0], adv)
                for index, word in sorted(stream_words(job, first, job["rb_start"]).items()):
                    lines.append(f"ifft {index} {word:016x}")
                streamed = 1
        ds_class = trk_ds if trk_enable else cfg_ds
        if job["ds_ovr"] is not None:
            ds_class = job["ds_ovr"]
        if job["snr_ovr"] is not None:
            snr_class = job["snr_ovr"]
        lines.append(f"class {job['ctx']} {ds_class} {snr_class}")
        for sym in symbols:
            value, combined = noise_by_rule(job, est_syms, per_symbol, sym)
            tolerance = (NOISE_SIGMAS * spread / np.sqrt(combined) if noise > 0 and awgn_check
                         else -1.0)
            lines.append(f"noise {job['ctx']} {sym} {value} {awgn:.1f} {tolerance:.3f}")
    lines.append(f"ifft_count {streamed * (2 if again and not ifft_hold else 1)}")
    lines += expected
    lines.append("end")
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    classes = [line for line in lines if line.startswith("class ")]
    print(f"chest_cases: {case} written to {args.out}, {len(expected)} expected words, "
          f"{', '.join(classes)}")


if __name__ == "__main__":
    main()
