"""Resource layout of a job: DMRS positions, segments and data REs."""

from dataclasses import dataclass, field
from typing import Dict, List

import numpy as np

import dmrs


@dataclass
class Symbol:
    index: int
    dmrs: bool
    data: bool
    second: int
    position: int


@dataclass
class Layout:
    positions: List[int]
    width: int
    position_time2: List[int]
    symbols: List[Symbol]
    data_groups: List[int]
    ptrs_symbols: Dict[int, List[int]] = field(default_factory=dict)

    def dmrs_symbols(self):
        return [s for s in self.symbols if s.dmrs]

    def data_symbols(self):
        return [s for s in self.symbols if s.data]


def build(job):
    positions = dmrs.dmrs_positions(job.mapping_type_b, job.symbol_start, job.symbol_count,
                                    job.double_symbol, job.additional_positions,
                                    job.typea_pos3)
    width = 2 if job.double_symbol else 1
    time2 = [2 * p + width - 1 for p in positions]
    groups = 3 if job.dmrs_type2 else 2
    data_groups = list(range(job.cdm_no_data, groups))
    symbols = []
    for l in range(job.symbol_start, job.symbol_start + job.symbol_count):
        hit = [(index, l - p) for index, p in enumerate(positions) if p <= l < p + width]
        if hit:
            index, second = hit[0]
            symbols.append(Symbol(l, True, bool(data_groups), second, index))
        else:
            distance = [abs(2 * l - t) for t in time2]
            index = int(np.argmin(distance))
            symbols.append(Symbol(l, False, True, 0, index))
    dmrs_symbols = [p + i for p in positions for i in range(width)]
    ptrs = {}
    if not job.dfts:
        for port in job.ptrs_ports():
            ptrs[port] = ptrs_symbols(job.symbol_start, job.symbol_count, dmrs_symbols,
                                      job.ptrs_port[port].time_density)
    return Layout(positions, width, time2, symbols, data_groups, ptrs)


def ptrs_symbols(start, count, dmrs_symbols, time_density):
    """PT-RS symbols of one port in slot numbering.

    A symbol carries PT-RS when it is no DMRS symbol and lies a multiple of L after l_ref,
    the latest DMRS symbol before it (the second of a pair) or the allocation's first symbol.
    """
    out = []
    reference = start
    for l in range(start, start + count):
        if l in dmrs_symbols:
            reference = l
        elif (l - reference) % time_density == 0:
            out.append(l)
    return out


def ptrs_prbs(job, port):
    """Allocation PRBs that hold a PT-RS RE of the port."""
    entry = job.ptrs_port[port]
    return list(range(entry.rb_offset, job.prb_count, entry.freq_density))


def ptrs_subcarriers(job, port):
    """Carrier-relative subcarriers of the port's PT-RS REs in one of its symbols."""
    entry = job.ptrs_port[port]
    return np.array([12 * (job.prb_start + n) + entry.re_offset for n in ptrs_prbs(job, port)],
                    dtype=np.int64)


def stream_ports(job, lay, stream, symbol):
    """Ports of the stream that have PT-RS in the symbol."""
    return [p for p, symbols in lay.ptrs_symbols.items()
            if symbol.index in symbols and job.port_stream(p) == stream]


def stream_data_subcarriers(job, lay, symbol, stream):
    """Data subcarriers of one stream: those of the symbol less its own ports' PT-RS REs."""
    ks = data_subcarriers(job, lay, symbol)
    ports = stream_ports(job, lay, stream, symbol)
    if not ports:
        return ks
    taken = np.concatenate([ptrs_subcarriers(job, p) for p in ports])
    return ks[~np.isin(ks, taken)]


def data_subcarriers(job, lay, symbol):
    """Carrier-relative subcarriers that carry data in one symbol, increasing."""
    base = 12 * job.prb_start + np.arange(12 * job.prb_count)
    if not symbol.dmrs:
        return base
    keep = set()
    for group in lay.data_groups:
        keep.update(dmrs.cdm_group_subcarriers(job.dmrs_type2, group))
    mask = np.array([(k % 12) in keep for k in range(12)])
    return base[np.tile(mask, job.prb_count)]

