"""Resource layout of a job: DMRS positions, segments and data REs."""

from dataclasses import dataclass
from typing import List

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
    return Layout(positions, width, time2, symbols, data_groups)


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

