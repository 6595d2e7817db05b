# Stimulus files

import json

import numpy as np

from . import channel, jobs, ofdm, search
from .scene import PRE_FRACTION_BITS


def _hex_lines(words, digits):
    """One line per sample of (antennas, 2, count) words, two's complement."""
    mask = (1 << (4 * digits)) - 1
    antennas, _, count = words.shape
    columns = (words.transpose(2, 0, 1).reshape(count, 2 * antennas) & mask).astype(np.uint64)
    text = np.char.zfill(np.char.mod("%x", columns), digits)
    return "\n".join(" ".join(row) for row in text) + "\n"


def write_samples(path, adc):
    with open(path, "w") as handle:
        handle.write(_hex_lines(adc, 3))


def write_samples_binary(path, adc):
    """ADC codes as little-endian int16, four per sample in the hex file's order."""
    antennas, _, count = adc.shape
    adc.transpose(2, 0, 1).reshape(count, 2 * antennas).astype("<i2").tofile(path)


def write_pre(path, pre):
    with open(path, "w") as handle:
        handle.write(_hex_lines(pre, 8))


def read_hex(path, digits):
    """Read a sample file back as (antennas, 2, count) signed words."""
    rows = np.loadtxt(path, dtype=str, ndmin=2)
    values = np.vectorize(lambda word: int(word, 16))(rows).astype(np.int64)
    sign = 1 << (4 * digits - 1)
    values = np.where(values >= sign, values - 2 * sign, values)
    count, columns = values.shape
    return values.reshape(count, columns // 2, 2).transpose(1, 2, 0)


def sidecar(result, names):
    cells = []
    for cell in result["cells"]:
        slots = [{
            "index": record["index"],
            "frame": record["frame"],
            "slot": record["slot"],
            "start_sample": record["start_sample"],
            "ssb": record["ssb"],
        } for record in cell["records"]]
        cells.append({"cell_id": cell["config"].get("cell_id"), "slots": slots})
    profiles = {name: {"taps": channel.PROFILES[name],
                       "rms_delay_spread_ns": channel.rms_delay_spread_ns(name)}
                for name in channel.PROFILES}
    return {
        "files": names,
        "format": {
            "samples": "ant0 I, ant0 Q, ant1 I, ant1 Q, 12-bit two's complement, 3 hex digits",
            "pre": f"same order, 32-bit two's complement, {PRE_FRACTION_BITS} fractional bits, "
                   "in ADC LSB at the reference gain",
        },
        "sample_rate": ofdm.SAMPLE_RATE,
        "sample_count": int(result["adc"].shape[2]),
        "scale_lsb_per_unit_re": result["scale"],
        "reference_energy_lsb": result["reference_energy_lsb"],
        "noise_power_lsb": result["noise_power_lsb"],
        "clipped_words": result["clipped"],
        "config": result["config"],
        "cells": cells,
        "profiles": profiles,
    }


def write_grids(path, result):
    """Transmitted grids, RE kinds and data bits for offline checks."""
    arrays = {}
    for number, cell in enumerate(result["cells"]):
        for record in cell["records"]:
            key = f"cell{number}_slot{record['index']}"
            arrays[key + "_grid"] = record["grid"]
            arrays[key + "_kinds"] = record["kinds"]
            for layer, symbol, subcarriers, bits in record["bits"]:
                arrays[f"{key}_layer{layer}_symbol{symbol}_subcarriers"] = subcarriers
                arrays[f"{key}_layer{layer}_symbol{symbol}_bits"] = bits
    np.savez_compressed(path, **arrays)


def origin_of(result):
    """ORIGIN: the configured value, or the first cell's first slot start."""
    setup = result["config"].get("setup", {})
    if "origin" in setup:
        return int(setup["origin"])
    if not result["cells"]:
        return 0
    return int(round(result["cells"][0]["records"][0]["start_sample"]))


def write_all(prefix, result, with_pre=True):
    names = {"samples": prefix + ".hex", "sidecar": prefix + ".json", "grids": prefix + ".npz",
             "setup": prefix + ".setup", "beats": prefix + ".beats", "ssb": prefix + ".ssb"}
    write_samples(names["samples"], result["adc"])
    if with_pre:
        names["pre"] = prefix + ".pre"
        write_pre(names["pre"], result["pre"])
    write_grids(names["grids"], result)

    # Register setup, descriptors and the beats they must produce
    origin = origin_of(result)
    job_list = jobs.collect_jobs(result["config"], origin) if result["cells"] else []
    timing = result["config"].get("setup", {}).get("timing", 0)
    records = result["cells"][0]["records"] if result["cells"] else []
    beats = jobs.expected_beats(job_list, records, timing)
    sinr = []
    if result["cells"]:
        scale = result["scale"]
        sinr = jobs.closed_form_sinr(job_list, records, result["cells"][0]["config"].get("channel", {}),
                                     result["noise_power_lsb"] / scale ** 2)
    jobs.write_setup(names["setup"], jobs.setup_writes(result["config"], origin), job_list, sinr)
    jobs.write_beats(names["beats"], beats)
    ssbs = search.truth(result, origin)
    search.write_truth(names["ssb"], ssbs)

    summary = sidecar(result, names)
    summary["origin"] = origin
    summary["jobs"] = [{"T": job["T"], "words": [f"{word:08x}" for word in job["words"]],
                        "fields": job["fields"]} for job in job_list]
    summary["beat_count"] = len(beats)
    summary["ssb"] = ssbs
    with open(names["sidecar"], "w") as handle:
        json.dump(summary, handle, indent=1, default=_plain)
        handle.write("\n")
    return names


def _plain(value):
    if isinstance(value, np.integer):
        return int(value)
    if isinstance(value, np.floating):
        return float(value)
    if isinstance(value, np.ndarray):
        return value.tolist()
    raise TypeError(type(value))

