# Cell-search trials on a fixed seed

import copy

import numpy as np

from . import ofdm, search

PROFILES = ("short", "medium", "long")


def expand(config):
    """Draw the cell, CFO, timing and channel of one trial from the scene seed.

    The trial block gives the ranges: cfo_range in subcarrier spacings
    (uniform), the profile list and the largest timing offset in samples.
    """
    config = copy.deepcopy(config)
    trial = config.pop("trial")
    rng = np.random.default_rng([trial.get("stream", 7), config.get("seed", 1)])
    cfo_range = trial.get("cfo_range", 2.5)
    profiles = trial.get("profiles", list(PROFILES))
    period = search.period_samples(config["search"])

    # Keep the whole burst inside one search period
    latest = period - 2 * ofdm.SLOT_SAMPLES
    delay = float(rng.uniform(0.0, min(trial.get("max_delay", latest), latest)))
    cell_id = int(rng.integers(0, 1008))
    cfo = float(rng.uniform(-cfo_range, cfo_range))
    profile = profiles[int(rng.integers(0, len(profiles)))]

    cell = config["cells"][0]
    cell["cell_id"] = cell_id
    link = cell.setdefault("channel", {})
    link["profile"] = profile
    link["delay_samples"] = delay
    link["cfo_hz"] = cfo * search.SUBCARRIER_HZ
    link["cfo_phase"] = float(rng.uniform(-np.pi, np.pi))
    config["setup"] = dict(config.get("setup", {}))
    config["setup"]["origin"] = config.get("lead_samples", 1024)
    config["drawn"] = {"cell_id": cell_id, "cfo_subcarriers": cfo, "delay_samples": delay,
                       "profile": profile}
    return config
