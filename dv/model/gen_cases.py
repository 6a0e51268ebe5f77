#!/usr/bin/env python3
"""Write the testbench case folders from the JSON case definitions."""

import argparse
import copy
import itertools
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import channel  # noqa: E402
import descriptor  # noqa: E402
import dmrs  # noqa: E402
import image  # noqa: E402
import layout  # noqa: E402
import model  # noqa: E402

DRING_BASE = 0x0001_0000
CRING_BASE = 0x0002_0000
GRID_BASE = 0x0010_0000
LLR_BASE = 0x0800_0000
SEQ_BASE = 0x0400_0000
ROW_BYTES = 4 * 12 * 273
DEFAULT_DIAG_LOAD = 4


def default_scale(fields):
    groups = fields.get("cdm_no_data", 2)
    return int(round(2 ** 15 / np.sqrt(groups)))


def make_job(fields, defaults):
    merged = dict(defaults)
    merged.update(fields)
    layer_fields = merged.pop("layers", [{}])
    job = descriptor.Job()
    for key, value in merged.items():
        if key in ("channel", "antenna_offsets", "grid", "grid_prb", "grid_seed",
                   "reserved_ones", "ptrs", "ptrs_dfts"):
            continue
        if not hasattr(job, key):
            raise KeyError(f"unknown job field {key}")
        if isinstance(value, list):
            value = [int(v, 0) if isinstance(v, str) else v for v in value]
        elif isinstance(value, str):
            value = int(value, 0)
        setattr(job, key, value)
    if "diag_load" not in merged:
        job.diag_load = DEFAULT_DIAG_LOAD
    if "dmrs_scale" not in merged:
        job.dmrs_scale = default_scale(merged)
    if "num_layers" not in merged:
        job.num_layers = len(layer_fields)
    for index, lf in enumerate(layer_fields):
        lay = descriptor.Layer()
        if "delta" not in lf:
            group = lf.get("cdm_group", 0)
            lf = dict(lf, delta=2 * group if job.dmrs_type2 else group)
        for key, value in lf.items():
            if not hasattr(lay, key):
                raise KeyError(f"unknown layer field {key}")
            setattr(lay, key, value)
        job.layers[index] = lay
    set_ptrs(job, merged.get("ptrs"), merged.get("ptrs_dfts"))
    return job, merged


def set_ptrs(job, ptrs, dfts):
    """PT-RS fields from the case schema; values are written as given, valid or not.

    "ptrs" holds "ports", a list of port fields for ports 0 up (enabled unless "enable" is 0),
    and "take", the port index or null for each layer. Without "take" each port's own layer
    takes it. "ptrs_dfts" holds the DFT-s-OFDM fields and "nid".
    """
    if ptrs:
        for index, fields in enumerate(ptrs.get("ports", [])):
            port = descriptor.PtrsPort(enable=1)
            for key, value in fields.items():
                if not hasattr(port, key):
                    raise KeyError(f"unknown PT-RS port field {key}")
                setattr(port, key, value)
            job.ptrs_port[index] = port
        if "take" in ptrs:
            takes = ptrs["take"]
        else:
            takes = [None] * descriptor.MAX_LAYERS
            for index, port in enumerate(job.ptrs_port):
                if port.enable and port.layer < descriptor.MAX_LAYERS:
                    takes[port.layer] = index
        for layer, port in enumerate(takes):
            job.ptrs_take[layer] = descriptor.PtrsTake(take=int(port is not None),
                                                       port=port or 0)
    if dfts:
        fields = dict(dfts)
        job.ptrs_nid = fields.pop("nid", 0)
        entry = descriptor.PtrsDfts(enable=1)
        for key, value in fields.items():
            if not hasattr(entry, key):
                raise KeyError(f"unknown PT-RS DFT-s-OFDM field {key}")
            setattr(entry, key, value)
        job.ptrs_dfts = entry


class Allocator:
    def __init__(self, start, align=4096):
        self.next = start
        self.align = align

    def take(self, size):
        base = self.next
        self.next = (base + size + self.align - 1) // self.align * self.align
        return base


def place_job(job, merged, grids, llrs):
    offsets = merged.get("antenna_offsets", [0] * descriptor.MAX_ANTENNAS)
    if "symbol_stride" not in merged:
        job.symbol_stride = ROW_BYTES
    if "grid_base" not in merged:
        size = job.symbol_stride * dmrs.SYMBOLS_PER_SLOT + 64
        job.grid_base = [grids.take(size) + offsets[a] if a < job.num_antennas else 0
                         for a in range(descriptor.MAX_ANTENNAS)]
    if "llr_base" not in merged:
        counts = [0] * descriptor.MAX_STREAMS
        if descriptor.validate(job) == descriptor.ERR_NONE:
            counts = model.stream_bytes(job)
        job.llr_base = [llrs.take(max(counts[s], 32)) if s in job.streams() else 0
                        for s in range(descriptor.MAX_STREAMS)]


def write_sequences(memory, job, merged, seqs, seed):
    """Place the DMRS sequence image of a DFT-s-OFDM job; returns the sequence values."""
    count = len(layout.build(job).dmrs_symbols())
    images = channel.sequence_image(job, count, seed)
    if "seq_stride" not in merged:
        job.seq_stride = 4 * 6 * job.prb_count + 4
    if "seq_base" not in merged:
        job.seq_base = seqs.take(job.seq_stride * count) + 4
    stride = job.seq_stride
    for number, values in enumerate(images):
        memory.write_i16(job.seq_base + number * stride, values)
    return channel.sequence_values(images)


def write_grid(memory, job, merged, seed, sequences=None):
    kind = merged.get("grid", "signal")
    cfg = channel.ChannelConfig.from_dict(merged.get("channel", {}))
    seed = merged.get("grid_seed", seed)

    # grid_prb draws the grid of the same job at that first PRB and the same first CRB, and
    # moves it to the job's own PRBs, so that jobs at different positions see equal grids
    source = job
    if "grid_prb" in merged:
        source = copy.copy(job)
        source.prb_start = merged["grid_prb"]
        source.carrier_start = job.carrier_start + job.prb_start - source.prb_start
        if source.carrier_start < 0:
            raise ValueError("grid_prb needs a first CRB of 0 or more")
    if kind == "signal":
        y, _, _, _ = channel.receive(source, cfg, seed, sequences)
        gi, gq = channel.quantize(y)
    elif kind == "zero":
        shape = (job.num_antennas, dmrs.SYMBOLS_PER_SLOT, 12 * 273)
        gi = np.zeros(shape, dtype=np.int64)
        gq = np.zeros(shape, dtype=np.int64)
    elif kind == "saturated":
        cfg.amplitude = 1e6
        y, _, _, _ = channel.receive(job, cfg, seed, sequences)
        gi, gq = channel.quantize(y)
    else:
        raise ValueError(f"unknown grid kind {kind}")
    first = 12 * source.prb_start
    count = 12 * job.prb_count
    for a in range(job.num_antennas):
        for l in range(job.symbol_start, job.symbol_start + job.symbol_count):
            values = np.empty(2 * count, dtype=np.int64)
            values[0::2] = gi[a, l, first:first + count]
            values[1::2] = gq[a, l, first:first + count]
            memory.write_i16(job.grid_base[a] + l * job.symbol_stride + 48 * job.prb_start,
                             values)


def reserved_bits():
    """Every descriptor bit that no field uses, as an integer over the 256 bytes."""
    used = 0
    for name, (offset, width) in descriptor._DESC_MAP.items():
        if name not in descriptor._GROUPS:
            used |= ((1 << width) - 1) << offset
    for name, (_, _, _, entry_width) in descriptor._GROUPS.items():
        offset, width = descriptor._DESC_MAP[name]
        entry_used = descriptor.group_used_bits(name)
        for index in range(width // entry_width):
            used |= entry_used << (offset + entry_width * index)
    return ((1 << (8 * descriptor.DESC_BYTES)) - 1) & ~used


def expand_sweeps(definition):
    """Jobs of the definition, then one job per combination of each sweep's field values.

    A sweep holds "fields", a map from field to a list of values; an "allocation" value is
    a [symbol_start, symbol_count] pair.
    """
    jobs = list(definition.get("jobs", []))
    for sweep in definition.get("sweeps", []):
        names = list(sweep["fields"])
        for values in itertools.product(*(sweep["fields"][n] for n in names)):
            job = dict(sweep.get("job", {}))
            for name, value in zip(names, values):
                if name == "allocation":
                    job["symbol_start"], job["symbol_count"] = value
                else:
                    job[name] = value
            jobs.append(job)
    return jobs


def build_case(definition):
    seed = definition.get("seed", 1)
    defaults = definition.get("defaults", {})
    definition = dict(definition, jobs=expand_sweeps(definition))
    ring_log2 = max(4, int(np.ceil(np.log2(len(definition["jobs"]) + 1))))
    dring_log2 = definition.get("dring_log2", ring_log2)
    cring_log2 = definition.get("cring_log2", ring_log2)
    dring_base = int(str(definition.get("dring_base", DRING_BASE)), 0)
    cring_base = int(str(definition.get("cring_base", CRING_BASE)), 0)
    memory = image.Image()
    grids = Allocator(GRID_BASE)
    llrs = Allocator(LLR_BASE)
    seqs = Allocator(SEQ_BASE)
    jobs = []
    for index, fields in enumerate(definition["jobs"]):
        job, merged = make_job(fields, defaults)
        if "tag" not in merged:
            job.tag = 0x1000 + index
        place_job(job, merged, grids, llrs)
        if descriptor.validate(job) == descriptor.ERR_NONE:
            sequences = None
            if job.dfts:
                sequences = write_sequences(memory, job, merged, seqs, seed * 1000 + index)
            write_grid(memory, job, merged, seed * 1000 + index, sequences)
        slot = index % (1 << dring_log2)
        packed = descriptor.pack(job)
        if merged.get("reserved_ones"):
            packed = (int.from_bytes(packed, "little") | reserved_bits()).to_bytes(
                descriptor.DESC_BYTES, "little")
        memory.write(dring_base + slot * descriptor.DESC_BYTES, packed)
        jobs.append(job)
    if len(jobs) > (1 << dring_log2):
        raise ValueError("more jobs than ring entries")
    if dring_base < cring_base + (descriptor.RECORD_BYTES << cring_log2) and \
            cring_base < dring_base + (descriptor.DESC_BYTES << dring_log2):
        raise ValueError("the descriptor ring and the completion ring overlap")
    slot_ready = definition.get("slot_ready", max(j.slot_seq for j in jobs))
    # "fir_taps" maps a bank to seven taps that every set of that bank takes
    banks = model.coefficient_banks()
    for bank, taps in definition.get("fir_taps", {}).items():
        banks[int(bank)] = np.tile(np.asarray(taps, dtype=np.int64), (banks[int(bank)].shape[0], 1))
    config = model.Config(dring_base, dring_log2, cring_base, cring_log2, len(jobs), slot_ready,
                          model.coefficient_writes(banks))
    return memory, config, seed


def write_case(out, memory, config, seed, outcome):
    out.mkdir(parents=True, exist_ok=True)
    lines = [
        f"dring_base {config.dring_base:#x}",
        f"dring_log2 {config.dring_log2}",
        f"cring_base {config.cring_base:#x}",
        f"cring_log2 {config.cring_log2}",
        f"jobs {config.jobs}",
        f"slot_ready {config.slot_ready:#x}",
    ]
    for (bank, fir_set, tap), value in sorted(config.coef.items()):
        lines.append(f"coef {bank} {fir_set} {tap} {value}")
    for job, stream, base, size in outcome.regions:
        lines.append(f"region {job} {stream} {base:#x} {size}")
    lines.append(f"seed {seed}")
    (out / "config.txt").write_text("\n".join(lines) + "\n")
    memory.save(out / "mem.hex")
    outcome.llr.save(out / "expect_llr.hex", with_mask=True)
    with open(out / "expect_records.txt", "w") as handle:
        for r in outcome.records:
            parts = [f"tag {r['tag']:#x}", f"status {r['status']}", f"error {r['error']}",
                     "bytes " + " ".join(str(b) for b in r["bytes"])]
            for key in ("sinr", "rsrp", "timing", "cfo"):
                parts.append(key + " " + " ".join(str(v) for v in r[key]))
            handle.write(" ".join(parts) + "\n")
    with open(out / "pilots.txt", "w") as handle:
        for t in outcome.pilots:
            handle.write(f"{t[0]} {t[1]} {t[2]} {t[3]} {t[4]:x} {t[5]:x} {t[6]:x} {t[7]:x}\n")
    # measured CPE per job, port and PT-RS symbol, for the phase-wrap cover bins
    cpe_lines = [f"{job} {port} {symbol} {value}"
                 for job, detail in enumerate(outcome.details)
                 for port, symbols in sorted(detail.get("cpe", {}).items())
                 for symbol, value in sorted(symbols.items())]
    if cpe_lines:
        (out / "ptrs_cpe.txt").write_text("\n".join(cpe_lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    paths = sorted(args.cases.glob("*.json"))
    if args.names:
        paths = [p for p in paths if p.stem in args.names]
    if not paths:
        sys.exit(f"no case definitions in {args.cases}")
    for path in paths:
        definition = json.loads(path.read_text())
        memory, config, seed = build_case(definition)
        outcome = model.run(memory, config)
        write_case(args.out / path.stem, memory, config, seed, outcome)
        print(f"{path.stem}: {config.jobs} jobs, {len(outcome.pilots)} pilot transfers")


if __name__ == "__main__":
    main()
