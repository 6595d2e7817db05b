# Job descriptors, register setup and expected beats

import numpy as np

from . import channel, grid, nr, ofdm, search

JOB_SSB = search.JOB_SSB
JOB_PDCCH = 2
JOB_PDSCH = 3
MODULATION_CODE = {"QPSK": 0, "16QAM": 1, "64QAM": 2, "256QAM": 3}
EQUALIZED_UNIT = 2048

# Expected job outcomes and their event codes
OUTCOMES = {"done": 0, "late": 2, "no_bank": 3}

# A push refused with PUSH_MALFORMED, which writes no event
REFUSED = "malformed"

# Register byte addresses
REGISTERS = {
    "CTRL": 0x008, "STATUS": 0x00C, "IRQ_STATUS": 0x010, "IRQ_MASK": 0x014,
    "ORIGIN_LO": 0x048, "ORIGIN_HI": 0x04C, "TIMING": 0x050, "WINDOW": 0x054,
    "NCO_INC": 0x058, "CARRIER_INC": 0x05C, "CELL": 0x060, "FE_CFG": 0x064,
    "AGC_CFG": 0x068, "AGC_LIMITS": 0x06C, "WAKE_LEAD": 0x074, "DEADLINE": 0x078,
    "CHEST_CFG": 0x07C, "EQ_CFG": 0x080, "GATE_CFG": 0x084,
    "SEARCH_CFG": 0x088, "SEARCH_PERIOD": 0x08C, "TRK_CFG": 0x094,
    "DRX_CFG": 0x0B8, "DRX_SLEEP": 0x0BC, "DRX_LEAD0": 0x0C0, "DRX_LEAD1": 0x0C4,
}

# Descriptor fields as (word, lsb, width)
FIELDS = {
    "TYPE": (0, 0, 2), "IRQ": (0, 2, 1), "FORMAT": (0, 3, 1), "TAG": (0, 4, 4),
    "MOD": (0, 8, 2), "LAYERS": (0, 10, 1), "DOPPLER": (0, 11, 1),
    "DS_OVR": (0, 12, 1), "DS_CLASS": (0, 13, 2), "SNR_OVR": (0, 15, 1), "SNR_CLASS": (0, 16, 2),
    "START_SYM": (0, 18, 4), "NUM_SYM": (0, 22, 4),
    "T_LO": (1, 0, 32), "T_HI": (2, 0, 32),
    "FRAME": (3, 0, 10), "SLOT": (3, 10, 4), "RB_START": (3, 14, 5), "RB_NUM": (3, 19, 5),
    "DMRS_TYPE": (3, 24, 1), "DOUBLE": (3, 25, 1), "CDM_NODATA": (3, 26, 2), "PORT": (3, 28, 4),
    "NID": (4, 0, 16), "NSCID": (4, 16, 1), "DMRS_POS": (4, 17, 14),
    "CAPTURE": (5, 0, 14), "SSB_INDEX": (5, 14, 3), "HALF_FRAME": (5, 17, 1),
    "K_SSB": (5, 18, 4),
}


def pack(fields):
    words = [0] * 6
    for name, value in fields.items():
        word, lsb, width = FIELDS[name]
        if value < 0 or value >= (1 << width):
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        words[word] |= value << lsb
    return words


def carrier_inc(frequency_hz):
    fraction = (frequency_hz / ofdm.SAMPLE_RATE) % 1.0
    return int(round(fraction * (1 << 32))) % (1 << 32)


def collect_jobs(config, origin):
    """Jobs of the first cell in queue order, each with its descriptor fields."""
    cell = config["cells"][0]
    jobs = []
    for kind, entries in ((JOB_PDCCH, cell.get("pdcch", [])), (JOB_PDSCH, cell.get("pdsch", []))):
        for entry in entries:
            options = entry.get("job", {})
            if options.get("skip"):
                continue
            index = entry.get("slot_index", 0)
            frame, slot, _ = grid.slot_numbers(cell, index)
            start = origin + index * ofdm.SLOT_SAMPLES + options.get("t_offset", 0)
            fields = {
                "TYPE": kind, "IRQ": options.get("irq", 0), "FORMAT": options.get("format", 0),
                "TAG": options.get("tag", len(jobs)), "DOPPLER": options.get("doppler", 0),
                "START_SYM": entry.get("start_symbol", 0),
                "NUM_SYM": entry.get("symbols", 14 if kind == JOB_PDSCH else 1),
                "T_LO": start & 0xFFFFFFFF, "T_HI": start >> 32,
                "FRAME": frame, "SLOT": slot,
                "RB_START": entry.get("rb_start", 0),
                "RB_NUM": entry.get("rb_count", 25 if kind == JOB_PDSCH else 24),
            }
            for name in ("DS_OVR", "DS_CLASS", "SNR_OVR", "SNR_CLASS", "CAPTURE"):
                if name.lower() in options:
                    fields[name] = options[name.lower()]
            if kind == JOB_PDSCH:
                dmrs = entry.get("dmrs", {})
                ports = dmrs.get("ports", list(range(entry.get("layers", 1))))
                position = 0
                for symbol in dmrs.get("symbols", [2]):
                    position |= 1 << symbol
                fields.update({
                    "MOD": MODULATION_CODE[entry.get("modulation", "QPSK")],
                    "LAYERS": entry.get("layers", 1) - 1,
                    "DMRS_TYPE": dmrs.get("type", 1) - 1,
                    "DOUBLE": dmrs.get("length", 1) - 1,
                    "CDM_NODATA": dmrs.get("cdm_groups_without_data", 2),
                    "PORT": ports[0],
                    "NID": dmrs.get("scrambling_id", 0),
                    "NSCID": dmrs.get("n_scid", 0),
                    "DMRS_POS": position,
                })
                if "dmrs_pos" in options:
                    fields["DMRS_POS"] = options["dmrs_pos"]
            else:
                fields.update({"MOD": 0, "LAYERS": 0, "CDM_NODATA": 1,
                               "NID": entry.get("scrambling_id", 0)})
            outcome = options.get("expect", "done")
            if outcome not in OUTCOMES and outcome != REFUSED:
                raise ValueError(f"unknown job outcome {outcome}")
            push_at = options.get("push_at")
            jobs.append({"kind": kind, "entry": entry, "slot_index": index, "T": start,
                         "fields": fields, "words": pack(fields),
                         "order": options.get("queue_order", len(jobs)),
                         "expect": outcome,
                         "push_at": None if push_at is None else start + push_at})
    jobs += search.search_jobs(config, origin, pack)
    jobs += search.ssb_jobs(config, origin, pack)
    jobs.sort(key=lambda job: (job["T"], job["order"]))
    return jobs


def setup_writes(config, origin):
    """Register writes as (address, value, sample count or None), enable last.

    Writes with a sample count are issued once the counter reaches it, which
    is the origin plus the configured offset.
    """
    setup = config.get("setup", {})
    carrier = config["carrier"]
    cell = config["cells"][0] if config["cells"] else {"cell_id": 0}
    values = {
        "CELL": cell.get("cell_id", 0) | (carrier.get("crb_offset", 0) << 16),
        "CARRIER_INC": carrier_inc(carrier.get("frequency_hz", 0.0)),
        "TIMING": setup.get("timing", 0) & 0xFFFF,
        "WINDOW": setup.get("window", 0),
        "WAKE_LEAD": setup.get("wake_lead", 256),
        "DEADLINE": setup.get("deadline", 0),
        "EQ_CFG": setup.get("llr_scale", 16),
        "ORIGIN_LO": origin & 0xFFFFFFFF,
        "ORIGIN_HI": origin >> 32,
    }
    values.update(search.search_registers(config))
    for name, value in setup.get("registers", {}).items():
        values[name] = value
    writes = [(REGISTERS[name], value & 0xFFFFFFFF, None, None) for name, value in values.items()]
    writes.append((REGISTERS["CTRL"], 1, None, None))
    for timed in setup.get("timed", []):
        writes.append((REGISTERS[timed["register"]], timed["value"] & 0xFFFFFFFF,
                       origin + timed["at"], timed.get("edge")))
    return writes


def data_subcarriers(fields, symbol):
    """Data subcarriers of a job on one symbol, by the interface rules."""
    rb_start = fields["RB_START"]
    span = np.arange(rb_start * 12, (rb_start + fields["RB_NUM"]) * 12)
    if fields["TYPE"] == JOB_PDCCH:
        return span[span % 4 != 1]
    marked = [bit for bit in range(14) if (fields["DMRS_POS"] >> bit) & 1]
    pilots = set(marked)
    if fields["DOUBLE"]:
        pilots |= {bit + 1 for bit in marked}
    if symbol not in pilots:
        return span
    within = span % 12
    if fields["DMRS_TYPE"] == 0:
        group = within % 2
    else:
        group = within // 2 % 3
    return span[group >= fields["CDM_NODATA"]]


def expected_beats(jobs, records, timing):
    """Beats of every job in output order, with the bits and symbols that were sent."""
    slots = {}
    for job in jobs:
        if job["expect"] == "done" and job["kind"] in (JOB_PDCCH, JOB_PDSCH, JOB_SSB):
            slots.setdefault(job["T"], []).append(job)
    beats = []
    for start in sorted(slots):
        members = slots[start]
        counts = {id(job): 0 for job in members}
        totals = {}
        plans = {}
        for job in members:
            fields = job["fields"]
            symbols = range(fields["START_SYM"], fields["START_SYM"] + fields["NUM_SYM"])
            if job["kind"] == JOB_SSB:
                kinds_of = records[job["slot_index"]]["kinds"]
                plans[id(job)] = {symbol: pbch_subcarriers(fields, kinds_of[symbol])
                                  for symbol in symbols}
            else:
                plans[id(job)] = {symbol: data_subcarriers(fields, symbol) for symbol in symbols}
            totals[id(job)] = sum(len(subcarriers) for subcarriers in plans[id(job)].values()) * (
                fields.get("LAYERS", 0) + 1)
        for symbol in range(nr.SYMBOLS_PER_SLOT):
            for job in members:
                if symbol not in plans[id(job)]:
                    continue
                record = records[job["slot_index"]]
                sent = _sent_lookup(record, job)
                fields = job["fields"]
                order = nr.BITS_PER_SYMBOL[job["entry"].get("modulation", "QPSK")]
                last_sample = (start + timing + ofdm.SYMBOL_OFFSETS[symbol] + ofdm.CP_LENGTHS[symbol]
                               + ofdm.FFT_SIZE - 1)
                # A late PDSCH counts from its push when that comes later
                if job["push_at"] is not None:
                    last_sample = max(last_sample, job["push_at"])
                for subcarrier in plans[id(job)][symbol]:
                    for layer in range(fields.get("LAYERS", 0) + 1):
                        counts[id(job)] += 1
                        tuser = ((layer << 1) | (symbol << 2) | ((subcarrier // 12) << 6)
                                 | ((subcarrier % 12) << 11))
                        known, bits = sent.get((layer, symbol, int(subcarrier)), (0, 0))
                        value = record["grid"][layer, symbol, subcarrier]
                        beats.append({
                            "tid": fields["TAG"],
                            "tuser": tuser,
                            "tkeep": 0x3F if fields.get("FORMAT", 0) else (1 << order) - 1,
                            "tlast": int(counts[id(job)] == totals[id(job)]),
                            "known": known,
                            "bits": bits,
                            "eq_re": int(np.round(value.real * EQUALIZED_UNIT)),
                            "eq_im": int(np.round(value.imag * EQUALIZED_UNIT)),
                            "last_sample": int(last_sample),
                        })
    return beats


def closed_form_sinr(jobs, records, link, noise_power):
    """Post-MMSE SINR in dB of each layer of every FORMAT 1 PDSCH job on a fixed matrix channel.

    Each layer's power is the mean power of its data REs in the sent grid, and
    the noise is the AWGN power per RE. Other channels give no value.
    """
    if noise_power <= 0.0:
        return []
    found = []
    for job in jobs:
        fields = job["fields"]
        if job["kind"] != JOB_PDSCH or job["expect"] != "done" or not fields.get("FORMAT", 0):
            continue
        record = records[job["slot_index"]]
        matrix = channel.fixed_matrix(link, record["grid"].shape[0], 2)
        if matrix is None:
            continue
        matrix = matrix * 10.0 ** (link.get("power_db", 0.0) / 20.0)

        # Skip a job with no data RE, which has no SINR field
        symbols = range(fields["START_SYM"], fields["START_SYM"] + fields["NUM_SYM"])
        if not any(data_subcarriers(fields, symbol).size for symbol in symbols):
            continue

        # Columns scaled by the layer powers of the job's data REs
        layers = fields.get("LAYERS", 0) + 1
        columns = []
        for layer in range(layers):
            values = [record["grid"][layer, symbol, data_subcarriers(fields, symbol)]
                      for symbol in symbols]
            power = float(np.mean(np.abs(np.concatenate(values)) ** 2))
            columns.append(matrix[:, layer] * np.sqrt(power))
        link_matrix = np.stack(columns, axis=1)
        inverse = np.linalg.inv(np.eye(layers) + link_matrix.conj().T @ link_matrix / noise_power)
        for layer in range(layers):
            sinr = 1.0 / inverse[layer, layer].real - 1.0
            found.append((fields["TAG"], layer, 10.0 * np.log10(sinr)))
    return found


def pbch_subcarriers(fields, kinds):
    """PBCH data subcarriers of one symbol inside the job's SSB, as the grid was built."""
    first = 12 * fields["RB_START"] + fields.get("K_SSB", 0)
    span = np.arange(first, first + grid.SSB_SUBCARRIERS)
    return span[kinds[span] == grid.RE_PBCH]


def _sent_lookup(record, job):
    """Map (layer, symbol, subcarrier) to the bits the grid holds for the job's kind."""
    wanted = {JOB_PDSCH: grid.RE_DATA, JOB_PDCCH: grid.RE_PDCCH, JOB_SSB: grid.RE_PBCH}[job["kind"]]
    table = {}
    for layer, symbol, subcarriers, bits in record["bits"]:
        order = bits.size // max(subcarriers.size, 1)
        for position, subcarrier in enumerate(subcarriers):
            if record["kinds"][symbol, subcarrier] != wanted:
                continue
            word = 0
            for index in range(order):
                word |= int(bits[position * order + index]) << index
            table[(layer, symbol, int(subcarrier))] = (1, word)
    return table


def write_setup(path, writes, jobs, sinr=()):
    """Setup lines for the testbench.

    W address value: write at setup. T count address value: write once the
    counter reaches count. C count address value edge: write that completes
    edge clock edges after the strobe of sample count is sampled. P words: push
    at setup. L count words: push at a sample count. M words: push at setup
    that must be refused as malformed. X tag code: an expected rejection.
    S tag layer centi-dB: the closed-form post-SINR of a layer.
    """
    with open(path, "w") as handle:
        for address, value, count, edge in writes:
            if count is None:
                handle.write(f"W {address:03x} {value:08x}\n")
            elif edge is None:
                handle.write(f"T {count:x} {address:03x} {value:08x}\n")
            else:
                handle.write(f"C {count:x} {address:03x} {value:08x} {edge:x}\n")
        for job in jobs:
            words = " ".join(f"{word:08x}" for word in job["words"])
            if job["expect"] == REFUSED:
                handle.write(f"M {words}\n")
            elif job["push_at"] is None:
                handle.write(f"P {words}\n")
            else:
                handle.write(f"L {job['push_at']:x} {words}\n")
        for job in jobs:
            if job["expect"] in OUTCOMES and job["expect"] != "done":
                handle.write(f"X {job['fields']['TAG']:x} {OUTCOMES[job['expect']]:x}\n")
        for tag, layer, value in sinr:
            handle.write(f"S {tag:x} {layer:x} {int(round(100.0 * value))}\n")


def write_beats(path, beats):
    with open(path, "w") as handle:
        for beat in beats:
            handle.write(f"{beat['tid']:x} {beat['tuser']:04x} {beat['tkeep']:02x} {beat['tlast']} "
                         f"{beat['known']} {beat['bits']:02x} {beat['eq_re'] & 0xFFFF:04x} "
                         f"{beat['eq_im'] & 0xFFFF:04x} {beat['last_sample']}\n")
