import itertools

import numpy as np
import pytest

import descriptor
import dmrs
import gen_cases
import layout
import model


def standard_ptrs_symbols(dmrs_pairs, time_density, length):
    """TS 38.211 section 6.4.1.2.2.1, steps 1 to 5, relative to the allocation start.

    dmrs_pairs lists each DMRS position as the tuple of its symbols.
    """
    dmrs_symbols = {l for pair in dmrs_pairs for l in pair}
    out = []
    i = 0
    reference = 0
    while reference + i * time_density < length:
        window = range(max(reference + (i - 1) * time_density + 1, reference),
                       reference + i * time_density + 1)
        overlap = [pair for pair in dmrs_pairs if any(l in window for l in pair)]
        if overlap:
            i = 1
            reference = overlap[0][-1]
            continue
        out.append(reference + i * time_density)
        i += 1
    assert not dmrs_symbols & set(out)
    return out


def _configurations():
    for mapping_b, start, count, double, additional, pos3 in itertools.product(
            (0, 1), range(14), range(1, 15), (0, 1), range(4), (0, 1)):
        if mapping_b and pos3:
            continue
        positions = dmrs.dmrs_positions(mapping_b, start, count, double, additional, pos3)
        if positions is not None:
            yield mapping_b, start, count, double, additional, pos3, positions


CONFIGURATIONS = list(_configurations())


def test_configurations_cover_every_table():
    kinds = {(c[0], c[3]) for c in CONFIGURATIONS}
    assert kinds == {(0, 0), (0, 1), (1, 0), (1, 1)}
    assert {len(c[6]) for c in CONFIGURATIONS} == {1, 2, 3, 4}


@pytest.mark.parametrize("time_density", [1, 2, 4])
def test_symbols_follow_the_lref_procedure(time_density):
    for mapping_b, start, count, double, additional, pos3, positions in CONFIGURATIONS:
        job = descriptor.Job(mapping_type_b=mapping_b, symbol_start=start, symbol_count=count,
                             double_symbol=double, additional_positions=additional,
                             typea_pos3=pos3, prb_count=3)
        job.ptrs_port[1] = descriptor.PtrsPort(1, 0, 2, time_density, 0, 0)
        width = 2 if double else 1
        pairs = [tuple(p - start + j for j in range(width)) for p in positions]
        expected = [start + l for l in standard_ptrs_symbols(pairs, time_density, count)]
        lay = layout.build(job)
        assert lay.ptrs_symbols == {1: expected}, (mapping_b, start, count, double, additional)


def test_lref_examples():
    # type A, DMRS at 2 and 11 in a 14-symbol allocation
    assert standard_ptrs_symbols([(2,), (11,)], 1, 14) == [0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 12, 13]
    assert standard_ptrs_symbols([(2,), (11,)], 4, 14) == [0, 6, 10]
    assert standard_ptrs_symbols([(2,), (5,), (8,), (11,)], 2, 14) == [0, 4, 7, 10, 13]
    assert standard_ptrs_symbols([(0, 1), (9, 10)], 2, 14) == [3, 5, 7, 12]


def _independent_bytes(job):
    """Data REs of each stream counted RE by RE, with the PT-RS symbols of the standard."""
    positions = descriptor.positions(job)
    width = 2 if job.double_symbol else 1
    dmrs_symbols = {p + j for p in positions for j in range(width)}
    pairs = [tuple(p - job.symbol_start + j for j in range(width)) for p in positions]
    groups = 3 if job.dmrs_type2 else 2
    result = [0] * 4
    for stream in job.streams():
        layers = [lay for lay in job.active_layers() if lay.stream == stream]
        ports = [p for p in job.ptrs_ports()
                 if job.layers[job.ptrs_port[p].layer].stream == stream]
        count = 0
        for l in range(job.symbol_start, job.symbol_start + job.symbol_count):
            taken = set()
            for p in ports:
                entry = job.ptrs_port[p]
                symbols = standard_ptrs_symbols(pairs, entry.time_density, job.symbol_count)
                if l - job.symbol_start in symbols:
                    n = entry.rb_offset
                    while n < job.prb_count:
                        taken.add(12 * n + entry.re_offset)
                        n += entry.freq_density
            for k in range(12 * job.prb_count):
                if l in dmrs_symbols:
                    group = (k % 6) // 2 if job.dmrs_type2 else k % 2
                    data = group >= job.cdm_no_data and group < groups
                else:
                    data = k not in taken
                count += data
        result[stream] = count * sum(lay.qm for lay in layers)
    return result


def _random_job(rng):
    while True:
        mapping_b, start, count, double, additional, pos3, _ = CONFIGURATIONS[
            rng.integers(len(CONFIGURATIONS))]
        dmrs_type2 = int(rng.integers(2))
        groups = 3 if dmrs_type2 else 2
        layers = int(rng.integers(1, 5))
        job = descriptor.Job(mapping_type_b=mapping_b, symbol_start=start, symbol_count=count,
                             double_symbol=double, additional_positions=additional,
                             typea_pos3=pos3, dmrs_type2=dmrs_type2,
                             cdm_no_data=int(rng.integers(1, groups + 1)),
                             prb_count=int(rng.integers(1, 12)), num_layers=layers,
                             num_antennas=4, symbol_stride=13104)
        for index in range(layers):
            lay = job.layers[index]
            lay.stream = int(rng.integers(3))
            lay.cdm_group = int(rng.integers(job.cdm_no_data))
            lay.delta = 2 * lay.cdm_group if dmrs_type2 else lay.cdm_group
        qm = {s: int(rng.choice([2, 4, 6, 8])) for s in range(3)}
        for lay in job.active_layers():
            lay.qm = qm[lay.stream]
        subcarriers = {}
        for port, layer in enumerate(rng.permutation(layers)[:rng.integers(0, layers + 1)]):
            lay = job.layers[int(layer)]
            density = int(rng.choice([2, 4]))
            limit = job.prb_count % density or density
            choices = [k for k in range(12) if descriptor.is_dmrs_subcarrier(job, lay, k)
                       and k not in subcarriers.get(lay.stream, set())]
            re_offset = int(rng.choice(choices))
            subcarriers.setdefault(lay.stream, set()).add(re_offset)
            job.ptrs_port[port] = descriptor.PtrsPort(1, int(layer), density,
                                                      int(rng.choice([1, 2, 4])), re_offset,
                                                      int(rng.integers(limit)))
        if descriptor.validate(job) == descriptor.ERR_NONE:
            return job


def test_stream_bytes_against_an_re_count():
    rng = np.random.default_rng(7)
    with_ports = 0
    for _ in range(400):
        job = _random_job(rng)
        with_ports += bool(job.ptrs_ports())
        assert model.stream_bytes(job) == _independent_bytes(job), job
    assert with_ports > 200


def test_ports_of_two_streams_on_one_re():
    fields = {"prb_count": 5, "num_antennas": 2,
              "layers": [{"qm": 2, "stream": 0}, {"qm": 4, "stream": 1}],
              "ptrs": {"ports": [{"layer": 0, "freq_density": 2, "time_density": 1,
                                  "re_offset": 4, "rb_offset": 0},
                                 {"layer": 1, "freq_density": 4, "time_density": 2,
                                  "re_offset": 4, "rb_offset": 0}]}}
    job, _ = gen_cases.make_job(fields, {})
    job.layers[1].delta = 0
    assert descriptor.validate(job) == descriptor.ERR_NONE
    # 13 data symbols of 60 REs; stream 0 loses 3 REs in each, stream 1 2 REs in 6 of them
    assert model.stream_bytes(job) == [2 * (780 - 39), 4 * (780 - 12), 0, 0]
    assert model.stream_bytes(job) == _independent_bytes(job)
    lay = layout.build(job)
    sym = next(s for s in lay.symbols if s.index == 4)
    ks = layout.data_subcarriers(job, lay, sym)
    zero = layout.stream_data_subcarriers(job, lay, sym, 0)
    one = layout.stream_data_subcarriers(job, lay, sym, 1)
    assert set(ks) - set(zero) == {4, 28, 52}
    assert set(ks) - set(one) == {4, 52}
