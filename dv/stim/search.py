# Search and SSB jobs of a scene

import numpy as np

from . import grid, ofdm, scene

JOB_SEARCH = 0
JOB_SSB = 1

# Search register defaults, as the block resets them
THRESHOLD = 0x30
BURSTS = 4
PERIOD_SLOTS = 20

CFO_FRACTION_BITS = 12
SUBCARRIER_HZ = ofdm.SUBCARRIER_SPACING


def search_config(config):
    return config.get("search")


def period_samples(search):
    """SEARCH_PERIOD: period_samples if given, else period_slots whole slots."""
    if "period_samples" in search:
        return int(search["period_samples"])
    return search.get("period_slots", PERIOD_SLOTS) * ofdm.SLOT_SAMPLES


def search_jobs(config, origin, pack):
    """The SEARCH job of the scene, if it has one."""
    search = search_config(config)
    if not search or search.get("skip"):
        return []
    start = origin + search.get("slot_index", 0) * ofdm.SLOT_SAMPLES + search.get("t_offset", 0)
    fields = {"TYPE": JOB_SEARCH, "IRQ": search.get("irq", 0), "TAG": search.get("tag", 0),
              "T_LO": start & 0xFFFFFFFF, "T_HI": start >> 32}
    return [{"kind": JOB_SEARCH, "entry": search, "slot_index": search.get("slot_index", 0),
             "T": start, "fields": fields, "words": pack(fields),
             "order": search.get("queue_order", 0), "expect": search.get("expect", "done"),
             "push_at": None}]


def ssb_jobs(config, origin, pack):
    """SSB jobs on the first cell, one per entry of ssb_jobs."""
    jobs = []
    cell = config["cells"][0]
    ssb = cell.get("ssb", {})
    first_subcarrier = ssb.get("first_subcarrier", grid.SSB_SEARCH_FIRST)
    for number, entry in enumerate(config.get("ssb_jobs", [])):
        index = entry.get("slot_index", 0)
        frame, slot, _ = grid.slot_numbers(cell, index)
        start = origin + index * ofdm.SLOT_SAMPLES + entry.get("t_offset", 0)
        ssb_index = entry.get("ssb_index", 0)
        fields = {
            "TYPE": JOB_SSB, "IRQ": entry.get("irq", 0), "TAG": entry.get("tag", 8 + number),
            "START_SYM": 2 if ssb_index % 2 == 0 else 8, "NUM_SYM": 4,
            "T_LO": start & 0xFFFFFFFF, "T_HI": start >> 32,
            "FRAME": frame, "SLOT": slot,
            "RB_START": first_subcarrier // 12, "RB_NUM": entry.get("rb_num", 20),
            "SSB_INDEX": entry.get("expect_index", ssb_index),
            "HALF_FRAME": entry.get("expect_half_frame", ssb.get("half_frame", 0)),
            "K_SSB": first_subcarrier % 12,
        }
        jobs.append({"kind": JOB_SSB, "entry": entry, "slot_index": index, "T": start,
                     "fields": fields, "words": pack(fields),
                     "order": entry.get("queue_order", 0), "expect": entry.get("expect", "done"),
                     "push_at": None if "push_at" not in entry else start + entry["push_at"]})
    return jobs


def search_registers(config):
    """SEARCH_CFG and SEARCH_PERIOD values, or nothing without a search."""
    search = search_config(config)
    if not search:
        return {}
    value = (search.get("threshold", THRESHOLD) | (search.get("margin", 0) << 8)
             | (search.get("bursts", BURSTS) << 16))
    return {"SEARCH_CFG": value, "SEARCH_PERIOD": period_samples(search)}


def cfo_units(cfo_hz):
    """CFO in 2^-12 subcarrier spacings, the record's unit."""
    return int(round(cfo_hz / SUBCARRIER_HZ * (1 << CFO_FRACTION_BITS)))


def truth(result, origin):
    """Every SSB that the scene transmits, one row per cell and SSB.

    pss_sample is the first sample after the PSS cyclic prefix at the
    receiver, without the channel's own spread.
    """
    rows = []
    search = search_config(result["config"])
    for number, cell in enumerate(result["cells"]):
        config = cell["config"]
        link = config.get("channel", {})
        for record in cell["records"]:
            for ssb in record["ssb"]:
                symbol = ssb["first_symbol"]
                position = (record["start_sample"] + ofdm.SYMBOL_OFFSETS[symbol]
                            + ofdm.CP_LENGTHS[symbol])

                # Leave out the SSBs of a cell while its level steps silence it
                lead = result["config"]["lead_samples"]
                if scene.level_at(link, position - lead) == 0.0:
                    continue
                rows.append({
                    "cell": number,
                    "cell_id": config["cell_id"],
                    "ssb_index": ssb["index"],
                    "half_frame": config.get("ssb", {}).get("half_frame", 0),
                    "slot_index": record["index"],
                    "pss_sample": float(position),
                    "cfo_hz": link.get("cfo_hz", 0.0),
                    "cfo_units": cfo_units(link.get("cfo_hz", 0.0)),
                    "power_db": link.get("power_db", 0.0),
                })
    if search:
        start = origin + search.get("slot_index", 0) * ofdm.SLOT_SAMPLES + search.get("t_offset", 0)
        period = period_samples(search)
        for row in rows:
            row["burst"] = int(np.floor((row["pss_sample"] - start) / period))
    return rows


def write_truth(path, rows):
    """One line per transmitted SSB for the testbench.

    S cell_id ssb_index half_frame burst pss_sample cfo_units
    """
    with open(path, "w") as handle:
        for row in rows:
            handle.write(f"S {row['cell_id']} {row['ssb_index']} {row['half_frame']} "
                         f"{row.get('burst', -1)} {int(round(row['pss_sample']))} "
                         f"{row['cfo_units']}\n")
