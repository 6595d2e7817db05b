# Sample stream of one scene

import copy

import numpy as np

from . import channel, grid, ofdm

DEFAULTS = {
    "seed": 1,
    "slots": 1,
    "lead_samples": 1024,
    "tail_samples": 256,
    "carrier": {"n_rb": 25, "crb_offset": 0, "frequency_hz": 0.0},
    "cells": [],
    "receiver": {
        "antennas": 2,
        "snr_db": None,
        "iq_gain_db": 0.0,
        "iq_phase_deg": 0.0,
        "dc_lsb": [0.0, 0.0],
        "backoff_db": 12.0,
        "scale": None,
        "level_steps": [],
        "tones": [],
        "noise_steps": [],
    },
}

FULL_SCALE = 2048.0
PRE_FRACTION_BITS = 16


def resolve(config):
    """Config with every default filled in."""
    merged = copy.deepcopy(DEFAULTS)
    for key, value in config.items():
        if isinstance(value, dict) and isinstance(merged.get(key), dict):
            merged[key].update(value)
        else:
            merged[key] = copy.deepcopy(value)
    return merged


def slot_move(cell, index):
    """Samples by which a cell sends slot index away from its nominal place.

    Each entry of slot_moves moves its slot and every later one, so a move of
    -547 at slot 2 starts slot 2 547 samples early. Slots that then overlap add.
    """
    return sum(int(move["samples"]) for move in cell.get("slot_moves", []) if move["slot"] <= index)


def cell_waveform(cell, carrier, slots, rng):
    """Transmit samples (ports, slots x 7,680 and any later moves) and the slot records of one cell."""
    records = []
    ports = cell.get("ports", 2)
    moves = [slot_move(cell, index) for index in range(slots)]
    if moves and moves[0] < 0:
        raise ValueError("slot 0 cannot move earlier")
    waveform = np.zeros((ports, slots * ofdm.SLOT_SAMPLES + max(moves + [0])), dtype=complex)
    for index in range(slots):
        built = grid.build_slot(cell, carrier, index, rng)
        start = index * ofdm.SLOT_SAMPLES + moves[index]
        for port in range(ports):
            waveform[port, start:start + ofdm.SLOT_SAMPLES] += ofdm.modulate_slot(
                built["grid"][port], carrier["frequency_hz"])
        built["index"] = index
        built["move"] = moves[index]
        records.append(built)
    return waveform, records


def quantize_pre(analog):
    """Pre-gain words, 16 fractional bits, saturated to 32 bits."""
    scaled = np.round(analog * (1 << PRE_FRACTION_BITS))
    limit = float(1 << 31)
    return np.clip(scaled, -limit, limit - 1).astype(np.int64)


def adc_from_pre(pre):
    """12-bit ADC codes from pre-gain words at the reference gain, half rounded up."""
    code = (pre + (1 << (PRE_FRACTION_BITS - 1))) >> PRE_FRACTION_BITS
    return np.clip(code, -2048, 2047)


def level_at(link, at):
    """Amplitude of a cell at a sample counted from the origin, from its level steps.

    Each step gives the level in dB against the cell's power_db from its sample
    on, and a null level silences the cell.
    """
    level = 1.0
    for step in sorted(link.get("power_steps", []), key=lambda item: item["at"]):
        if step["at"] <= at:
            level = 0.0 if step["db"] is None else 10.0 ** (step["db"] / 20.0)
    return level


def cell_levels(arrived, link, lead):
    """One cell's received samples with its level steps applied."""
    steps = sorted(link.get("power_steps", []), key=lambda item: item["at"])
    if not steps:
        return arrived
    gain = np.ones(arrived.shape[1])
    for step in steps:
        first = max(0, lead + int(step["at"]))
        gain[first:] = level_at(link, step["at"])
    return arrived * gain[None, :]


def signal_power(received):
    """Mean power of a received signal over the samples where it is not zero."""
    power = np.sum(np.abs(received) ** 2, axis=0)
    active = power > 1e-12 * max(float(np.max(power)), 1e-300)
    if not np.any(active):
        return 0.0
    return float(np.mean(power[active])) / received.shape[0]


def tone_samples(tone, reference_power, carrier, lead, count):
    """A tone on one carrier subcarrier, its level in dB against a reference power.

    Steps change the level from their sample after the first slot start on, as
    level steps do, and the phase runs on across them.
    """
    subcarrier_count = 12 * carrier["n_rb"]
    frequency_bin = tone["subcarrier"] - subcarrier_count // 2
    level = np.full(count, float(tone.get("db", 0.0)))
    for step in sorted(tone.get("steps", []), key=lambda item: item["at"]):
        level[max(0, lead + int(step["at"])):] = step["db"]
    amplitude = np.sqrt(reference_power * 10.0 ** (level / 10.0))
    phase = 2.0 * np.pi * frequency_bin * np.arange(count) / ofdm.FFT_SIZE + tone.get("phase", 0.0)
    return amplitude * np.exp(1j * phase)


def build(config):
    """Run one scene and return its streams and records."""
    config = resolve(config)
    rng = np.random.default_rng(config["seed"])
    carrier = config["carrier"]
    receiver = config["receiver"]
    antennas = receiver["antennas"]
    slots = config["slots"]
    count = config["lead_samples"] + slots * ofdm.SLOT_SAMPLES + config["tail_samples"]

    # Cells through their channels
    received = np.zeros((antennas, count), dtype=complex)
    cells = []
    first_power = 0.0
    for cell in config["cells"]:
        waveform, records = cell_waveform(cell, carrier, slots, rng)
        link = dict(cell.get("channel", {}))
        link["delay_samples"] = config["lead_samples"] + link.get("delay_samples", 0.0)
        arrived = cell_levels(channel.apply_channel(waveform, link, count, rng, antennas), link,
                              config["lead_samples"])
        if not cells:
            first_power = signal_power(arrived)
        received += arrived
        ratio = 1.0 + link.get("sco_ppm", 0.0) * 1e-6
        for record in records:
            record["start_sample"] = link["delay_samples"] + (
                record["index"] * ofdm.SLOT_SAMPLES + record["move"]) / ratio
        cells.append({"config": cell, "records": records})

    # Received energy per occupied RE of the first cell, mean over antennas
    reference_energy = 0.0
    if cells:
        first = cells[0]
        ports = first["records"][0]["grid"].shape[0]
        energy = np.zeros(ports)
        occupied = 0
        for record in first["records"]:
            used = (record["kinds"] != grid.RE_EMPTY) & (record["kinds"] != grid.RE_RESERVED)
            energy += np.sum(np.abs(record["grid"][:, used]) ** 2, axis=1)
            occupied += np.count_nonzero(used)
        link = first["config"].get("channel", {})
        gains = channel.mean_power_gains(link, ports, antennas)
        per_antenna = gains @ (energy / max(occupied, 1))
        reference_energy = float(np.mean(per_antenna)) * 10.0 ** (link.get("power_db", 0.0) / 10.0)

    # Receiver noise and analog impairments
    noise_power = 0.0
    if receiver["snr_db"] is not None:
        noise_power = reference_energy / 10.0 ** (receiver["snr_db"] / 10.0)
        received = channel.add_noise(received, noise_power, rng)
    received = channel.iq_imbalance(received, receiver["iq_gain_db"], receiver["iq_phase_deg"])

    # Scale to ADC units at the reference gain
    scale = receiver["scale"]
    if scale is None:
        rms = np.sqrt(np.mean(np.abs(received) ** 2))
        scale = FULL_SCALE * 10.0 ** (-receiver["backoff_db"] / 20.0) / max(rms, 1e-30)
    analog = received * scale

    # Add each tone against the first cell's received power, ahead of the level steps
    for tone in receiver["tones"]:
        analog += tone_samples(tone, first_power * scale ** 2, carrier, config["lead_samples"],
                               count)[None, :]

    # Add each noise step from its stream sample on, its RMS a multiple of the first cell's.
    # Draw every step from a separate generator to keep the earlier samples equal to those
    # of the scene without it.
    for number, step in enumerate(receiver["noise_steps"]):
        first = max(0, int(step["sample"]))
        power = first_power * scale ** 2 * float(step["amplitude"]) ** 2
        step_rng = np.random.default_rng([config["seed"], number + 1])
        analog[:, first:] = channel.add_noise(analog[:, first:], power, step_rng)

    # Level steps ahead of the ADC, each in dB from its sample after the first slot start on
    for step in receiver["level_steps"]:
        first = max(0, config["lead_samples"] + int(step["at"]))
        analog[:, first:] *= 10.0 ** (step["db"] / 20.0)
    dc = np.asarray(receiver["dc_lsb"], dtype=float)
    if dc.size == 2:
        analog = analog + (dc[0] + 1j * dc[1])
    else:
        analog = analog + (dc[0::2] + 1j * dc[1::2])[:, None]

    pre = np.stack([quantize_pre(analog.real), quantize_pre(analog.imag)], axis=1)
    adc = adc_from_pre(pre)
    return {
        "config": config,
        "cells": cells,
        "analog": analog,
        "pre": pre,
        "adc": adc,
        "scale": float(scale),
        "noise_power_lsb": float(noise_power * scale ** 2),
        "reference_energy_lsb": float(reference_energy * scale ** 2),
        "clipped": int(np.count_nonzero((adc == 2047) | (adc == -2048))),
    }
