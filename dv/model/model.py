"""Transaction-level model of the block: descriptor ring in, LLR images and records out."""

from dataclasses import dataclass, field
from typing import Dict, List

import numpy as np

import channel
import descriptor
import dmrs
import image
import layout
import receiver_fixed

CARRIER_SUBCARRIERS = 12 * 273
CHUNK_PRBS = 2


@dataclass
class Config:
    dring_base: int
    dring_log2: int
    cring_base: int
    cring_log2: int
    jobs: int
    slot_ready: int = 0
    coef: Dict = field(default_factory=dict)


@dataclass
class Outcome:
    llr: image.Image
    records: List[dict]
    pilots: List[tuple]
    regions: List[tuple]
    jobs: List[descriptor.Job]
    details: List[dict]


def read_grid(memory, job):
    """Received grid y[antenna, symbol, subcarrier] as complex, from 16-bit I and Q."""
    y = np.zeros((job.num_antennas, dmrs.SYMBOLS_PER_SLOT, CARRIER_SUBCARRIERS),
                 dtype=np.complex128)
    first = 12 * job.prb_start
    count = 12 * job.prb_count
    for a in range(job.num_antennas):
        for l in range(job.symbol_start, job.symbol_start + job.symbol_count):
            address = job.grid_base[a] + l * job.symbol_stride + 4 * first
            raw = np.frombuffer(memory.read(address, 4 * count), dtype="<i2").astype(np.int64)
            y[a, l, first:first + count] = raw[0::2] + 1j * raw[1::2]
    return y


def read_sequences(memory, job):
    """Sequence values of each DMRS symbol of a DFT-s-OFDM job."""
    lay = layout.build(job)
    length = 6 * job.prb_count
    images = []
    for number in range(len(lay.dmrs_symbols())):
        raw = memory.read(job.seq_base + number * job.seq_stride, 4 * length)
        images.append(np.frombuffer(raw, dtype="<i2").astype(np.int64))
    return channel.sequence_values(images)


def stream_layers(job):
    streams = {}
    for index, lay in enumerate(job.active_layers()):
        streams.setdefault(lay.stream, []).append(index)
    return streams


def stream_bytes(job):
    lay = layout.build(job)
    result = [0] * descriptor.MAX_STREAMS
    for stream, layers in stream_layers(job).items():
        count = sum(len(layout.stream_data_subcarriers(job, lay, s, stream))
                    for s in lay.data_symbols())
        result[stream] = count * sum(job.layers[l].qm for l in layers)
    return result


def pilot_stream(job_index, job):
    """Transfers of ckd_dmrs for one job: both estimation passes over every position."""
    lay = layout.build(job)
    first = 12 * job.prb_start
    count = 12 * job.prb_count
    codes = {}
    for sym in lay.dmrs_symbols():
        table = np.zeros((count, descriptor.MAX_LAYERS), dtype=np.int64)
        for index in range(job.num_layers):
            ks, neg_i, neg_q = dmrs.layer_pilots(job, index, sym.index, sym.second)
            if job.dfts:
                table[ks - first, index] = 4
            else:
                table[ks - first, index] = 4 + 2 * neg_i + neg_q
        codes[sym.index] = (sym.second, table)
    # a double-symbol pair is gathered chunk by chunk, the first symbol's chunk first
    chunk = 12 * CHUNK_PRBS if lay.width == 2 else count
    transfers = []
    for _ in range(2):
        for start in lay.positions:
            for low in range(0, count, chunk):
                for second in range(lay.width):
                    l = start + second
                    sec, table = codes[l]
                    for k in range(low, min(low + chunk, count)):
                        transfers.append((job_index, l, first + k, sec, *table[k]))
    return transfers


def llr_bytes(job, lay, llrs):
    """Signed 8-bit LLR bytes of every stream, in RE, layer and bit order."""
    out = {}
    for stream, layers in stream_layers(job).items():
        chunks = []
        for sym in lay.data_symbols():
            per_layer = [np.asarray(llrs[sym.index][index], dtype=np.int64) for index in layers]
            chunks.append(np.concatenate(per_layer, axis=1).ravel())
        values = np.concatenate(chunks) if chunks else np.zeros(0, dtype=np.int64)
        out[stream] = (values & 0xFF).astype(np.uint8).tobytes()
    return out


def coefficient_banks():
    """FIR banks that the cases load: bank 0 sees three pilots a side, bank 1 one."""
    return [receiver_fixed.design_coefficients(3), receiver_fixed.design_coefficients(1)]


def coefficient_writes(banks):
    writes = {}
    for bank, sets in enumerate(banks):
        for fir in range(sets.shape[0]):
            for tap in range(sets.shape[1]):
                writes[bank, fir, tap] = int(sets[fir, tap])
    return writes


def run(memory, config):
    """Run every descriptor of the ring in order with the fixed-point receiver."""
    banks = [np.zeros((16, 7), dtype=np.int64) for _ in range(2)]
    for (bank, fir, tap), value in config.coef.items():
        banks[bank][fir, tap] = value
    llr = image.Image()
    records = []
    pilots = []
    regions = []
    jobs = []
    details = []
    ring = 1 << config.dring_log2
    for index in range(config.jobs):
        slot = index % ring
        raw = memory.read(config.dring_base + slot * descriptor.DESC_BYTES, descriptor.DESC_BYTES)
        job = descriptor.unpack(raw)
        jobs.append(job)
        error = descriptor.validate(job)
        record = {"tag": job.tag, "ring_index": index & 0xFFFF, "slot_seq": job.slot_seq,
                  "end_of_slot": job.end_of_slot, "bytes": [0] * 4,
                  "sinr": [0] * 4, "rsrp": [0] * 4, "timing": [0] * 4, "cfo": [0] * 4}
        if error:
            record.update(status=descriptor.STATUS_INVALID, error=error)
            records.append(record)
            details.append({})
            continue
        counts = stream_bytes(job)
        for stream in job.streams():
            regions.append((index, stream, job.llr_base[stream], counts[stream]))
        pilots.extend(pilot_stream(index, job))
        y = read_grid(memory, job)
        sequences = read_sequences(memory, job) if job.dfts else None
        result = receiver_fixed.run(job, y, banks[job.fir_bank], sequences)
        lay = result["layout"]
        data = llr_bytes(job, lay, result["llr"])
        for stream, content in data.items():
            assert len(content) == counts[stream]
            if content:
                llr.write(job.llr_base[stream], content)
        record.update(status=descriptor.STATUS_OK, error=0, bytes=counts)
        record.update(result["report"])
        records.append(record)
        details.append(result)
    return Outcome(llr, records, pilots, regions, jobs, details)
