# Stimulus self-test

import glob
import os
import random
import subprocess
import sys
import tempfile

import numpy as np
import py3gpp
from scipy.special import j0

from . import channel, files, grid, jobs, nr, ofdm, scene, search

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

RESULTS = []


def check(name, condition, detail=""):
    RESULTS.append(bool(condition))
    print(f"selftest: {'ok  ' if condition else 'FAIL'} {name} {detail}", flush=True)


def db(value):
    return 10.0 * np.log10(max(float(value), 1e-30))


def evm_db(received, expected):
    return db(np.mean(np.abs(received - expected) ** 2) / np.mean(np.abs(expected) ** 2))


# Bit-serial Gold sequence, written apart from py3gpp
def gold_reference(c_init, length):
    first = [1] + [0] * 30
    second = [(c_init >> bit) & 1 for bit in range(31)]
    total = 1600 + length
    for n in range(total - 31):
        first.append(first[n + 3] ^ first[n])
        second.append(second[n + 3] ^ second[n + 2] ^ second[n + 1] ^ second[n])
    return np.array([first[n + 1600] ^ second[n + 1600] for n in range(length)], dtype=np.uint8)


def test_sequences():
    for c_init in (0, 1, 0x5A5A5A5, (1 << 31) - 1, 123456789):
        check(f"gold c_init {c_init:#x}", np.array_equal(nr.gold(c_init, 300), gold_reference(c_init, 300)))

    rng = np.random.default_rng(3)
    for ours, theirs in (("QPSK", "qpsk"), ("16QAM", "16qam"), ("64QAM", "64qam"), ("256QAM", "256qam")):
        bits = rng.integers(0, 2, 64 * nr.BITS_PER_SYMBOL[ours])
        error = np.max(np.abs(nr.qam_map(bits, ours) - py3gpp.nrSymbolModulate(bits, theirs)))
        check(f"{ours} mapping against py3gpp", error < 1e-12)

    for cell_id in (0, 1, 17, 502, 1007):
        for ibar in (0, 3, 7):
            error = np.max(np.abs(nr.pbch_dmrs(cell_id, ibar) - nr.pbch_dmrs_formula(cell_id, ibar)))
            check(f"PBCH DMRS cell {cell_id} ibar {ibar}", error < 1e-12)

    # PSS by its own recursion, 3GPP TS 38.211, 7.4.2.2.1
    x = [0, 1, 1, 0, 1, 1, 1]
    for n in range(120):
        x.append((x[n + 4] + x[n]) % 2)
    for cell_id in (0, 1, 2, 334):
        expected = 1 - 2 * np.array([x[(n + 43 * (cell_id % 3)) % 127] for n in range(127)])
        check(f"PSS cell {cell_id}", np.array_equal(nr.pss(cell_id), expected))


def test_pdsch_dmrs():
    cases = [(1, 0, 0, 25, 0), (1, 3, 5, 10, 1000), (2, 0, 0, 25, 65535), (2, 7, 4, 21, 17),
             (1, 19, 2, 3, 42), (2, 12, 10, 15, 511)]
    for config_type, slot, rb_start, rb_count, scrambling_id in cases:
        carrier = py3gpp.nrCarrierConfig(NSizeGrid=25)
        carrier.NSlot = slot
        config = py3gpp.nrPDSCHConfig()
        config.NSizeBWP = 25
        config.NStartBWP = 0
        config.PRBSet = list(range(rb_start, rb_start + rb_count))
        config.SymbolAllocation = [0, 14]
        config.DMRS.DMRSConfigurationType = config_type
        config.DMRS.DMRSTypeAPosition = 2
        config.DMRS.DMRSAdditionalPosition = 2
        config.DMRS.NIDNSCID = scrambling_id
        theirs = py3gpp.nrPDSCHDMRS(config, carrier)
        indices = py3gpp.nrPDSCHDMRSIndices(carrier, config)
        symbols = [int(symbol) for symbol in np.unique(indices // 300)]

        values = []
        positions = []
        for symbol in symbols:
            subcarriers, part = nr.pdsch_dmrs_res(config_type, 0, slot, symbol, 0, rb_start, rb_count,
                                                  0, scrambling_id, 0)
            values.append(part)
            positions.append(symbol * 300 + subcarriers)
        name = f"PDSCH DMRS type {config_type} slot {slot} RBs {rb_start}+{rb_count} id {scrambling_id}"
        check(name + " values", np.max(np.abs(np.concatenate(values) - theirs)) < 1e-12)
        check(name + " positions", np.array_equal(np.concatenate(positions), indices))

    # CRB offset, n_SCID and OCC against the port-0 sequence
    base, values = nr.pdsch_dmrs_res(1, 0, 4, 3, 0, 3, 10, 0, 77, 0)
    shifted, moved = nr.pdsch_dmrs_res(1, 0, 4, 3, 0, 0, 10, 3, 77, 0)
    check("PDSCH DMRS CRB offset", np.array_equal(shifted + 36, base) and np.allclose(moved, values))
    scid = nr.pdsch_dmrs_res(1, 0, 4, 3, 0, 3, 10, 0, 77, 1)[1]
    direct = nr.qpsk_from_gold(nr.pdsch_dmrs_cinit(4, 3, 77, 0) + 1, 6 * 13)[18:]
    check("PDSCH DMRS n_SCID", np.allclose(scid, direct))
    odd = nr.pdsch_dmrs_res(1, 1, 4, 3, 0, 3, 10, 0, 77, 0)[1]
    check("PDSCH DMRS port 1001 OCC", np.allclose(odd[0::2], values[0::2]) and np.allclose(odd[1::2], -values[1::2]))
    late = nr.pdsch_dmrs_res(2, 7, 4, 4, 1, 3, 10, 0, 77, 0)
    early = nr.pdsch_dmrs_res(2, 1, 4, 4, 1, 3, 10, 0, 77, 0)
    check("PDSCH DMRS type 2 port 1007 time OCC", np.allclose(late[1], -early[1]) and np.array_equal(late[0], early[0]))

    subcarriers, _ = nr.pdcch_dmrs_res(0, 0, 2, 6, 0, 1)
    check("PDCCH DMRS every fourth subcarrier, offset 1",
          np.array_equal(subcarriers % 4, np.ones(18)) and subcarriers[0] == 25 and subcarriers.size == 18)


def test_ssb_placement():
    cell = {"cell_id": 45, "ports": 1, "ssb": {"indices": [0, 1], "first_subcarrier": 30}}
    carrier = {"n_rb": 25, "crb_offset": 0}
    built = grid.build_slot(cell, carrier, 0, np.random.default_rng(0))
    block = built["grid"][0, 2:6, 30:270].reshape(-1)
    check("PSS placed", np.array_equal(block[py3gpp.nrPSSIndices()].real, nr.pss(45)))
    check("SSS placed", np.array_equal(block[py3gpp.nrSSSIndices()].real, nr.sss(45)))
    check("PBCH DMRS placed", np.allclose(block[py3gpp.nrPBCHDMRSIndices(45)], nr.pbch_dmrs(45, 0)))
    kinds = built["kinds"][2:6, 30:270].reshape(-1)
    check("PBCH data REs", np.array_equal(np.flatnonzero(kinds == grid.RE_PBCH), py3gpp.nrPBCHIndices(45)))
    second = built["grid"][0, 8:12, 30:270].reshape(-1)
    check("second SSB uses ibar 1", np.allclose(second[py3gpp.nrPBCHDMRSIndices(45)], nr.pbch_dmrs(45, 1)))


def test_ofdm():
    rng = np.random.default_rng(5)
    values = (rng.standard_normal((14, 300)) + 1j * rng.standard_normal((14, 300))) / np.sqrt(2)
    for carrier_hz in (0.0, 2.1e9 + 15e3 * 3):
        ours = ofdm.modulate_slot(values, carrier_hz)
        theirs, _ = py3gpp.nrOFDMModulate(grid=values.T.copy(), scs=15, initialNSlot=0, Nfft=512,
                                          SampleRate=7680000, CarrierFrequency=carrier_hz)
        error = np.max(np.abs(ours - theirs * np.sqrt(512)))
        check(f"OFDM modulation against py3gpp at {carrier_hz / 1e6:.3f} MHz", error < 1e-7, f"{error:.2e}")
        back = ofdm.demodulate_slot(ours, carrier_hz, advance=18)
        check("OFDM demodulation with window advance 18", np.max(np.abs(back - values)) < 1e-9)


def pdsch_scene(**receiver):
    config = {
        "seed": 21, "slots": 1, "lead_samples": 640,
        "carrier": {"n_rb": 25, "crb_offset": 2, "frequency_hz": 2.1e9 + 45e3},
        "cells": [{"cell_id": 3, "ports": 2,
                   "pdsch": [{"slot_index": 0, "modulation": "64QAM", "layers": 2,
                              "dmrs": {"type": 1, "symbols": [2, 11], "ports": [0, 1], "scrambling_id": 3}}],
                   "channel": {"profile": "identity"}}],
        "receiver": dict({"backoff_db": 12.0}, **receiver),
    }
    return config


def received_grids(result, antenna, start, ratio=1.0, cfo_hz=0.0, advance=0):
    """Demodulate one slot of the stream from its float start sample."""
    analog = result["analog"][antenna] / result["scale"]
    if cfo_hz:
        analog = analog * np.exp(-2j * np.pi * cfo_hz * np.arange(analog.size) / ofdm.SAMPLE_RATE)
    positions = start + np.arange(ofdm.SLOT_SAMPLES) / ratio
    if ratio != 1.0 or start != int(start):
        samples = channel.sample_at(analog, positions)
    else:
        samples = analog[int(start):int(start) + ofdm.SLOT_SAMPLES]
    return ofdm.demodulate_slot(samples, result["config"]["carrier"]["frequency_hz"], advance)


def data_evm(result, rx_grid, antenna):
    record = result["cells"][0]["records"][0]
    data = record["kinds"] == grid.RE_DATA
    return evm_db(rx_grid[data], record["grid"][antenna][data])


def test_stream():
    result = scene.build(pdsch_scene())
    start = result["cells"][0]["records"][0]["start_sample"]

    # File round trip
    with tempfile.TemporaryDirectory() as folder:
        names = files.write_all(os.path.join(folder, "case"), result)
        adc = files.read_hex(names["samples"], 3)
        pre = files.read_hex(names["pre"], 8)
    check("sample file round trip", np.array_equal(adc, result["adc"]))
    check("pre-gain file round trip", np.array_equal(pre, result["pre"]))
    check("ADC words from pre-gain words", np.array_equal(scene.adc_from_pre(pre), adc))

    # Quantized stream without noise
    quantized = (adc[:, 0, :] + 1j * adc[:, 1, :]) / result["scale"]
    for antenna in range(2):
        rx = ofdm.demodulate_slot(quantized[antenna, int(start):int(start) + ofdm.SLOT_SAMPLES],
                                  result["config"]["carrier"]["frequency_hz"])
        value = data_evm(result, rx, antenna)
        check(f"12-bit stream EVM antenna {antenna}", value < -50.0, f"{value:.1f} dB")
    rx = ofdm.demodulate_slot(quantized[0, int(start):int(start) + ofdm.SLOT_SAMPLES], 0.0)
    value = data_evm(result, rx, 0)
    check("upconversion phase is present", value > -10.0, f"{value:.1f} dB without it")

    # AWGN at 30 dB
    noisy = scene.build(pdsch_scene(snr_db=30.0))
    for antenna in range(2):
        value = data_evm(noisy, received_grids(noisy, antenna, start), antenna)
        check(f"30 dB SNR gives 30 dB EVM, antenna {antenna}", abs(value + 30.0) < 0.5, f"{value:.2f} dB")

    # CFO and sample-clock offset, undone by the check
    config = pdsch_scene()
    config["cells"][0]["channel"].update({"cfo_hz": 1234.5, "sco_ppm": 40.0, "delay_samples": 3.3})
    shifted = scene.build(config)
    record = shifted["cells"][0]["records"][0]
    ratio = 1.0 + 40e-6
    rx = received_grids(shifted, 1, record["start_sample"], ratio, 1234.5)
    value = data_evm(shifted, rx, 1)
    check("CFO and SCO stream recovered", value < -40.0, f"{value:.1f} dB")
    check("slot start follows delay", abs(record["start_sample"] - 643.3) < 1e-9)

    # Level steps scale the stream from their sample on and leave the DC offset
    plain = scene.build(pdsch_scene(dc_lsb=[5.0, -3.0]))
    stepped = scene.build(pdsch_scene(dc_lsb=[5.0, -3.0], level_steps=[{"at": 100, "db": -6.0}]))
    first = 640 + 100
    dc = 5.0 - 3.0j
    same = np.allclose(plain["analog"][:, :first], stepped["analog"][:, :first])
    ratio = (stepped["analog"][:, first:] - dc) / np.where(plain["analog"][:, first:] == dc, 1.0,
                                                             plain["analog"][:, first:] - dc)
    moved = np.allclose(ratio[plain["analog"][:, first:] != dc], 10.0 ** (-6.0 / 20.0))
    check("level step from its sample on", same and moved)

    # Tone on carrier subcarrier 250 against the cell's power, raised by 18 dB at a step
    toned = scene.build(pdsch_scene(tones=[{"subcarrier": 250, "db": -6.0,
                                            "steps": [{"at": 3000, "db": 12.0}]}]))
    tone = toned["analog"] - result["analog"]
    cell = result["analog"][:, 640:640 + ofdm.SLOT_SAMPLES]
    reference = np.mean(np.abs(cell) ** 2)
    before = db(np.mean(np.abs(tone[:, :640 + 3000]) ** 2) / reference)
    after = db(np.mean(np.abs(tone[:, 640 + 3000:]) ** 2) / reference)
    turn = np.delete(tone[0, 1:] / tone[0, :-1], 640 + 3000 - 1)
    check("tone level against the cell", abs(before + 6.0) < 0.01 and abs(after - 12.0) < 0.01,
          f"{before:.2f} dB, {after:.2f} dB")
    check("tone on FFT bin 100", np.allclose(turn, np.exp(2j * np.pi * 100 / 512)))

    # Noise step at twice the cell's amplitude from stream sample 3,000, earlier samples kept
    stepped = scene.build(pdsch_scene(noise_steps=[{"sample": 3000, "amplitude": 2.0}]))
    added = stepped["analog"] - result["analog"]
    kept = np.array_equal(stepped["adc"][:, :, :3000], result["adc"][:, :, :3000])
    level = db(np.mean(np.abs(added[:, 3000:]) ** 2) / reference)
    check("noise step from its sample on", kept and not np.any(added[:, :3000]))
    check("noise step level against the cell", abs(level - db(4.0)) < 0.2, f"{level:.2f} dB")


def test_channels():
    rng = np.random.default_rng(9)
    doppler = 500.0
    lags = (2000, 6000)
    samples = np.array([channel.fading(rng, lags[-1] + 1, doppler)[[0, *lags]] for _ in range(4000)])
    power = np.mean(np.abs(samples[:, 0]) ** 2)
    check("fading power is one", abs(power - 1.0) < 0.05, f"{power:.3f}")
    for column, lag in enumerate(lags, start=1):
        measured = np.mean(samples[:, column] * np.conj(samples[:, 0])).real
        expected = j0(2 * np.pi * doppler * lag / ofdm.SAMPLE_RATE)
        check(f"fading autocorrelation at lag {lag} follows J0", abs(measured - expected) < 0.05,
              f"{measured:.3f} against {expected:.3f}")

    for name in channel.PROFILES:
        delays, powers = channel.profile_taps(name)
        check(f"profile {name} powers sum to one", abs(powers.sum() - 1.0) < 1e-12,
              f"rms delay spread {channel.rms_delay_spread_ns(name):.0f} ns")

        config = pdsch_scene()
        cell = config["cells"][0]
        cell["ports"] = 1
        cell["pdsch"][0].update({"layers": 1, "dmrs": {"symbols": [2], "ports": [0]}})
        cell["channel"] = {"profile": name, "doppler_hz": 0.0}
        result = scene.build(config)
        record = result["cells"][0]["records"][0]
        rx = received_grids(result, 0, record["start_sample"])
        sent = record["grid"][0]
        response = rx[0] / sent[0]
        worst = max(evm_db(rx[symbol], response * sent[symbol]) for symbol in range(14) if symbol != 2)
        check(f"profile {name} static channel ISI floor", worst < -35.0, f"{worst:.1f} dB")

    rng = np.random.default_rng(4)
    tone = np.exp(2j * np.pi * 0.05 * np.arange(4096))
    skewed = channel.iq_imbalance(tone, 1.0, 5.0)
    spectrum = np.abs(np.fft.fft(skewed)) ** 2
    gain = 10 ** (1.0 / 20)
    phi = np.deg2rad(5.0)
    k1 = (1 + gain * np.exp(-1j * phi)) / 2
    k2 = (1 - gain * np.exp(1j * phi)) / 2
    measured = db(spectrum[round(0.05 * 4096)] / spectrum[4096 - round(0.05 * 4096)])
    check("IQ imbalance image rejection", abs(measured - db(abs(k1) ** 2 / abs(k2) ** 2)) < 0.1,
          f"{measured:.2f} dB")

    noise = channel.add_noise(np.zeros((2, 200000), dtype=complex), 0.5, rng)
    check("AWGN power", abs(np.mean(np.abs(noise) ** 2) - 0.5) < 0.01)


def include_values(name):
    values = {}
    with open(os.path.join(ROOT, "rtl", "include", name)) as handle:
        for line in handle:
            words = line.replace(";", " ").split()
            if len(words) >= 5 and words[0] == "localparam" and words[-2] == "=":
                text = words[-1]
                values[words[-3]] = int(text.split("'h")[-1], 16) if "'h" in text else int(text.split("'d")[-1])
    return values


def test_layouts():
    defs = include_values("snp_defs.vh")
    regs = include_values("snp_regs.vh")
    for name, (word, lsb, _) in jobs.FIELDS.items():
        if name.startswith("T_"):
            continue
        keys = [f"SNP_D{word}_{name}_LSB", f"SNP_D{word}_{name}_BIT"]
        found = [defs[key] for key in keys if key in defs]
        check(f"descriptor field {name} agrees with snp_defs.vh", found == [lsb], f"{found} against {lsb}")
    for name, address in jobs.REGISTERS.items():
        check(f"register {name} agrees with snp_regs.vh", regs.get(f"SNP_REG_{name}") == address)
    check("TUSER layout agrees with snp_defs.vh",
          (defs["SNP_TUSER_ERROR_BIT"], defs["SNP_TUSER_LAYER_BIT"], defs["SNP_TUSER_SYM_LSB"],
           defs["SNP_TUSER_RB_LSB"], defs["SNP_TUSER_SC_LSB"]) == (0, 1, 2, 6, 11))
    offsets = [defs[f"SNP_SYM_OFFSET_{symbol}"] for symbol in range(14)]
    check("symbol offsets agree with snp_defs.vh", offsets == list(ofdm.SYMBOL_OFFSETS))


def hard_bits(value, modulation):
    """Nearest constellation point's bits, by search over every point."""
    order = nr.BITS_PER_SYMBOL[modulation]
    words = np.arange(1 << order)
    bits = (words[:, None] >> np.arange(order)[None, :]) & 1
    points = nr.qam_map(bits.reshape(-1), modulation)
    return int(words[np.argmin(np.abs(points - value))])


def test_beats():
    config = pdsch_scene()
    cell = config["cells"][0]
    cell["pdcch"] = [{"slot_index": 0, "start_symbol": 0, "symbols": 2, "rb_start": 1, "rb_count": 18,
                      "scrambling_id": 9, "job": {"tag": 5}}]
    cell["pdsch"][0].update({"start_symbol": 2, "symbols": 12, "rb_start": 3, "rb_count": 20,
                             "modulation": "16QAM", "job": {"tag": 9, "format": 1}})
    cell["pdsch"][0]["dmrs"].update({"type": 2, "symbols": [2, 9], "length": 2,
                                     "cdm_groups_without_data": 1})
    result = scene.build(config)
    origin = files.origin_of(result)
    job_list = jobs.collect_jobs(result["config"], origin)
    beats = jobs.expected_beats(job_list, result["cells"][0]["records"], 0)
    record = result["cells"][0]["records"][0]
    rx = [received_grids(result, antenna, record["start_sample"]) for antenna in range(2)]

    check("two jobs in queue order", [job["fields"]["TAG"] for job in job_list] == [5, 9])
    pdcch = [beat for beat in beats if beat["tid"] == 5]
    pdsch = [beat for beat in beats if beat["tid"] == 9]
    check("PDCCH beat count", len(pdcch) == 2 * 18 * 9, f"{len(pdcch)}")
    check("PDSCH beat count", len(pdsch) == (8 * 240 + 4 * 160) * 2, f"{len(pdsch)}")
    check("one TLAST per job", sum(beat["tlast"] for beat in pdcch) == 1 and pdcch[-1]["tlast"] == 1
          and sum(beat["tlast"] for beat in pdsch) == 1 and pdsch[-1]["tlast"] == 1)
    check("every beat has its bits", all(beat["known"] for beat in beats))

    errors = 0
    for beat in beats:
        tuser = beat["tuser"]
        layer = (tuser >> 1) & 1
        symbol = (tuser >> 2) & 15
        subcarrier = ((tuser >> 6) & 31) * 12 + ((tuser >> 11) & 15)
        modulation = "QPSK" if beat["tid"] == 5 else "16QAM"
        received = rx[layer][symbol, subcarrier]
        errors += hard_bits(received, modulation) != beat["bits"]
        if beat["tid"] == 9:
            errors += abs(complex(beat["eq_re"], beat["eq_im"]) / 2048 - received) > 0.01
    check("beat bits and symbols match the received grid", errors == 0, f"{errors} errors")


def model_dmrs(tool, **options):
    result = subprocess.run([tool] + [f"{name}={value}" for name, value in options.items()],
                            capture_output=True, text=True)
    if result.returncode != 0:
        return None
    table = np.loadtxt(result.stdout.splitlines(), ndmin=2)
    return table[:, 0].astype(int), table[:, 1] + 1j * table[:, 2]


def same_res(ours, theirs):
    return (theirs is not None and np.array_equal(ours[0], theirs[0])
            and np.max(np.abs(ours[1] - theirs[1])) < 1e-6)


def test_model_dmrs():
    """DMRS of random configurations against the C reference model's dump."""
    folder = os.path.join(ROOT, "build", "stim")
    os.makedirs(folder, exist_ok=True)
    tool = os.path.join(folder, "dmrs_dump")
    sources = sorted(glob.glob(os.path.join(ROOT, "dv", "model", "*.c")))
    command = ["cc", "-std=c99", "-O2", "-I" + os.path.join(ROOT, "dv", "model")] + sources + [
        os.path.join(ROOT, "dv", "model", "test", "dmrs_dump.c"), "-lm", "-o", tool]
    built = subprocess.run(command, capture_output=True, text=True)
    check("model DMRS dump builds", built.returncode == 0, built.stderr.strip()[:200])
    if built.returncode != 0:
        return

    draw = random.Random(7)
    mismatches = 0
    for _ in range(150):
        config_type = draw.choice([1, 2])
        double = draw.choice([0, 1])
        port = draw.randint(0, {(1, 0): 3, (1, 1): 7, (2, 0): 5, (2, 1): 11}[(config_type, double)])
        second = draw.randint(0, double)
        options = {"type": config_type, "double": double, "port": port, "nscid": draw.randint(0, 1),
                   "nid": draw.randint(0, 65535), "slot": draw.randint(0, 9),
                   "sym": draw.randint(second, 12), "second": second, "rb_start": draw.randint(0, 24),
                   "crb_offset": draw.randint(0, 274)}
        options["rb_num"] = draw.randint(1, 25 - options["rb_start"])
        group = nr.dmrs_port_table(config_type)[port][0]
        options["cdm"] = draw.randint(group + 1, 2 if config_type == 1 else 3)
        ours = nr.pdsch_dmrs_res(config_type, port, options["slot"], options["sym"], second,
                                 options["rb_start"], options["rb_num"], options["crb_offset"],
                                 options["nid"], options["nscid"])
        mismatches += not same_res(ours, model_dmrs(tool, **options))
    check("PDSCH DMRS agrees with the model in 150 configurations", mismatches == 0, f"{mismatches} differ")

    mismatches = 0
    for _ in range(50):
        options = {"pdcch": 1, "nid": draw.randint(0, 65535), "slot": draw.randint(0, 9),
                   "sym": draw.randint(0, 2), "rb_start": draw.randint(0, 24),
                   "crb_offset": draw.randint(0, 274)}
        options["rb_num"] = draw.randint(1, 25 - options["rb_start"])
        ours = nr.pdcch_dmrs_res(options["slot"], options["sym"], options["rb_start"], options["rb_num"],
                                 options["crb_offset"], options["nid"])
        mismatches += not same_res(ours, model_dmrs(tool, **options))
    check("PDCCH DMRS agrees with the model in 50 configurations", mismatches == 0, f"{mismatches} differ")


def test_search_scene():
    config = {"seed": 5, "slots": 2, "lead_samples": 700,
              "carrier": {"n_rb": 25, "frequency_hz": 2140e6},
              "cells": [{"cell_id": 502, "ports": 1,
                         "ssb": {"indices": [0, 1, 2, 3], "half_frame": 1, "period_slots": 2},
                         "start_slot": 5, "channel": {"profile": "identity"}}],
              "receiver": {"snr_db": None, "antennas": 1},
              "search": {"slot_index": 0, "period_slots": 2, "bursts": 1}}
    result = scene.build(config)
    rows = search.truth(result, 700)
    check("search scene has four SSBs", len(rows) == 4, f"{len(rows)} rows")

    # Take each SSB back from its truth sample, carrier term and all
    received = result["analog"][0] / result["scale"]
    base = grid.SSB_SEARCH_FIRST
    for row in rows:
        start = int(round(row["pss_sample"]))
        first = 2 if row["ssb_index"] % 2 == 0 else 8
        symbols = []
        for offset in range(4):
            position = start + int(ofdm.SYMBOL_OFFSETS[first + offset] - ofdm.SYMBOL_OFFSETS[first])
            position += int(ofdm.CP_LENGTHS[first + offset] - ofdm.CP_LENGTHS[first])
            spectrum = np.fft.fft(received[position:position + ofdm.FFT_SIZE]) / np.sqrt(ofdm.FFT_SIZE)
            values = spectrum[ofdm.bins()] * np.exp(
                -1j * ofdm.upconversion_phase(first + offset, 2140e6))
            symbols.append(values)
        centre = base + 56 + np.arange(127)
        pss_error = np.max(np.abs(symbols[0][centre] - nr.pss(row["cell_id"])))
        sss_error = np.max(np.abs(symbols[2][centre] - nr.sss(row["cell_id"])))
        pilots = base + np.arange(240)[np.arange(240) % 4 == row["cell_id"] % 4]
        dmrs = nr.pbch_dmrs(row["cell_id"], row["ssb_index"] + 4 * row["half_frame"])
        dmrs_error = np.max(np.abs(symbols[1][pilots] - dmrs[:60]))
        check(f"SSB {row['ssb_index']} at sample {start}: PSS, SSS and PBCH DMRS",
              max(pss_error, sss_error, dmrs_error) < 1e-3,
              f"errors {pss_error:.1e} {sss_error:.1e} {dmrs_error:.1e}")
    # Cell level steps: silent up to sample 7,680, 6 dB down after, and silent SSBs left out
    stepped = dict(config, cells=[dict(config["cells"][0], channel={
        "profile": "identity", "power_steps": [{"at": 0, "db": None}, {"at": 7680, "db": -6.0}]})])
    quiet = scene.build(dict(stepped, receiver={"snr_db": None, "antennas": 1, "scale": 1.0}))
    loud = scene.build(dict(config, receiver={"snr_db": None, "antennas": 1, "scale": 1.0}))
    edge = 700 + 7680
    silent = np.max(np.abs(quiet["analog"][0, :edge])) == 0.0
    ratio = quiet["analog"][0, edge:] / np.where(loud["analog"][0, edge:] == 0, 1.0,
                                                  loud["analog"][0, edge:])
    scaled = np.allclose(ratio[loud["analog"][0, edge:] != 0], 10.0 ** (-6.0 / 20.0))
    check("cell level steps silence and scale the cell", silent and scaled)
    kept = search.truth(quiet, 700)
    check("truth leaves out SSBs of a silent cell", [row["ssb_index"] for row in kept] == [2, 3],
          f"{len(kept)} rows")
    check("search registers", search.search_registers(config) == {
        "SEARCH_CFG": 0x10030, "SEARCH_PERIOD": 15360})
    check("search period in samples", search.search_registers(
        dict(config, search=dict(config["search"], period_samples=28000)))["SEARCH_PERIOD"] == 28000)
    check("record CFO unit", search.cfo_units(-22500.0) == -6144)


def main():
    print("selftest: sequences", flush=True)
    test_sequences()
    print("selftest: PDSCH and PDCCH DMRS", flush=True)
    test_pdsch_dmrs()
    print("selftest: SSB placement", flush=True)
    test_ssb_placement()
    print("selftest: OFDM", flush=True)
    test_ofdm()
    print("selftest: sample stream", flush=True)
    test_stream()
    print("selftest: channels", flush=True)
    test_channels()
    print("selftest: register and descriptor layout", flush=True)
    test_layouts()
    print("selftest: expected beats", flush=True)
    test_beats()
    print("selftest: DMRS against the reference model", flush=True)
    test_model_dmrs()
    print("selftest: search scene", flush=True)
    test_search_scene()
    failed = RESULTS.count(False)
    print(f"{len(RESULTS) - failed} passed, {failed} failed")
    print("PASS" if failed == 0 else "FAIL")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
