import itertools

import pytest

import descriptor
import gen_cases


def _word(raw, offset):
    return int.from_bytes(raw[offset:offset + 4], "little")


def test_ptrs_field_offsets():
    job = descriptor.Job()
    for p, port in enumerate(job.ptrs_port):
        port.enable = 1
        port.layer = 3 - p
        port.freq_density = 5 + (p & 1)
        port.time_density = 7 - p
        port.re_offset = 15 - p
        port.rb_offset = 7 - p
    for i, entry in enumerate(job.ptrs_take):
        entry.take = i & 1
        entry.port = 3 - i
    job.ptrs_dfts = descriptor.PtrsDfts(enable=1, groups=0xF, samples=0xA, time_density=7,
                                        cover_index=3)
    job.ptrs_nid = 0xBEEF
    raw = descriptor.pack(job)
    for p in range(4):
        expected = (1 | (3 - p) << 1 | (5 + (p & 1)) << 4 | (7 - p) << 8 | (15 - p) << 12
                    | (7 - p) << 16)
        assert _word(raw, 0x90 + 4 * p) == expected
    assert _word(raw, 0xA0) == sum(((i & 1) | (3 - i) << 1) << (4 * i) for i in range(4))
    assert _word(raw, 0xA4) == 1 | 0xF << 4 | 0xA << 8 | 7 << 12 | 3 << 16
    assert _word(raw, 0xA8) == 0xBEEF
    assert raw[0xAC:] == bytes(0x100 - 0xAC)
    assert raw[:0x90] == descriptor.pack(descriptor.Job())[:0x90]
    again = descriptor.unpack(raw)
    assert again == job
    assert descriptor.pack(again) == raw


def test_reserved_bits_of_the_ptrs_group():
    reserved = gen_cases.reserved_bits()

    def word(offset):
        return (reserved >> (8 * offset)) & 0xFFFFFFFF

    assert [word(0x90 + 4 * p) for p in range(4)] == [0xFFF80888] * 4
    assert word(0xA0) == 0xFFFF8888
    assert word(0xA4) == 0xFFFC800E
    assert word(0xA8) == 0xFFFF0000
    assert all(word(offset) == 0xFFFFFFFF for offset in range(0xAC, 0x100, 4))


def _cp_job(prb_count=4, layers=2, streams=(0, 1), dmrs_type2=0):
    job = descriptor.Job(carrier_start=4, prb_start=8, prb_count=prb_count, num_antennas=4,
                         num_layers=layers, slot_number=1, symbol_stride=13104,
                         dmrs_type2=dmrs_type2, cdm_no_data=3 if dmrs_type2 else 2)
    job.grid_base = [0x100000 * (a + 1) for a in range(4)]
    job.llr_base = [0x800000 * (s + 1) for s in range(4)]
    for index in range(layers):
        lay = job.layers[index]
        lay.stream = streams[index]
        lay.cdm_group = index % 2
        lay.delta = 2 * lay.cdm_group if dmrs_type2 else lay.cdm_group
    return job


def _port(job, index, layer, freq_density=2, time_density=1, re_offset=None, rb_offset=0):
    if re_offset is None:
        re_offset = job.layers[layer].delta
    job.ptrs_port[index] = descriptor.PtrsPort(1, layer, freq_density, time_density, re_offset,
                                               rb_offset)
    return job


def _take(job, layer, port):
    job.ptrs_take[layer] = descriptor.PtrsTake(1, port)
    return job


def _dfts_job(prb_count=4, groups=2, samples=2, time_density=1):
    job = descriptor.Job(carrier_start=4, prb_start=8, prb_count=prb_count, num_antennas=1,
                         slot_number=1, symbol_stride=13104, dfts=1, seq_base=0x4000,
                         seq_stride=0x100)
    job.grid_base = [0x100000, 0, 0, 0]
    job.llr_base = [0x800000, 0, 0, 0]
    job.ptrs_dfts = descriptor.PtrsDfts(1, groups, samples, time_density, 0)
    return job


def test_ptrs_baselines_are_valid():
    job = _take(_port(_cp_job(), 0, 0), 0, 0)
    assert descriptor.validate(job) == descriptor.ERR_NONE
    assert descriptor.validate(_dfts_job()) == descriptor.ERR_NONE


def test_waveform():
    job = _port(_dfts_job(), 0, 0)
    job.ptrs_dfts.enable = 0
    assert descriptor.validate(job) == 17
    job = _take(_dfts_job(), 0, 0)
    job.ptrs_dfts.enable = 0
    assert descriptor.validate(job) == 17
    job = _cp_job()
    job.ptrs_dfts.enable = 1
    assert descriptor.validate(job) == 17
    # disabled ports, takes of unused layers and fields behind a clear enable are ignored
    job = _dfts_job()
    job.ptrs_port[2] = descriptor.PtrsPort(0, 3, 7, 7, 15, 7)
    job.ptrs_take[1] = descriptor.PtrsTake(1, 2)
    assert descriptor.validate(job) == descriptor.ERR_NONE
    job = _cp_job()
    job.ptrs_dfts = descriptor.PtrsDfts(0, 15, 15, 7, 3)
    assert descriptor.validate(job) == descriptor.ERR_NONE


def test_port_layer():
    assert descriptor.validate(_port(_cp_job(layers=2), 0, 1)) == descriptor.ERR_NONE
    job = _port(_cp_job(layers=2), 0, 1)
    job.ptrs_port[0].layer = 2
    assert descriptor.validate(job) == 18


def test_port_shared():
    job = _port(_port(_cp_job(streams=(0, 0)), 0, 0), 3, 0, re_offset=2)
    assert descriptor.validate(job) == 19
    job.ptrs_port[3].enable = 0
    assert descriptor.validate(job) == descriptor.ERR_NONE


@pytest.mark.parametrize("value", range(8))
def test_freq_density(value):
    job = _port(_cp_job(), 0, 0, freq_density=value)
    expected = descriptor.ERR_NONE if value in (2, 4) else 20
    assert descriptor.validate(job) == expected


@pytest.mark.parametrize("value", range(8))
def test_time_density(value):
    job = _port(_cp_job(), 0, 0, time_density=value)
    expected = descriptor.ERR_NONE if value in (1, 2, 4) else 21
    assert descriptor.validate(job) == expected
    job = _dfts_job(time_density=value)
    expected = descriptor.ERR_NONE if value in (1, 2) else 21
    assert descriptor.validate(job) == expected


@pytest.mark.parametrize("prbs", [1, 2, 3, 273])
@pytest.mark.parametrize("density", [2, 4])
def test_rb_offset_limit(prbs, density):
    # the limit is N_RB mod K where that is not zero, K otherwise
    limit = prbs % density or density
    for offset in range(8):
        job = _port(_cp_job(prb_count=prbs), 0, 0, freq_density=density, rb_offset=offset)
        job.prb_start = 0
        expected = descriptor.ERR_NONE if offset < limit else 22
        assert descriptor.validate(job) == expected, offset


def test_every_valid_port_keeps_a_ptrs_prb():
    for prbs in range(1, 274):
        for density in (2, 4):
            for offset in range(8):
                job = _port(_cp_job(prb_count=prbs), 0, 0, freq_density=density,
                            rb_offset=offset)
                job.prb_start = 0
                count = len(range(offset, prbs, density))
                valid = descriptor.validate(job) == descriptor.ERR_NONE
                assert not valid or count >= 1
                assert valid or descriptor.validate(job) == 22


@pytest.mark.parametrize("dmrs_type2,delta,allowed", [
    (0, 0, {0, 2, 4, 6, 8, 10}),
    (0, 1, {1, 3, 5, 7, 9, 11}),
    (1, 0, {0, 1, 6, 7}),
    (1, 2, {2, 3, 8, 9}),
    (1, 4, {4, 5, 10, 11}),
])
def test_re_offset(dmrs_type2, delta, allowed):
    for value in range(16):
        job = _cp_job(layers=1, dmrs_type2=dmrs_type2)
        job.layers[0].cdm_group = delta // 2 if dmrs_type2 else delta
        job.layers[0].delta = delta
        _port(job, 0, 0, re_offset=value)
        expected = descriptor.ERR_NONE if value in allowed else 23
        assert descriptor.validate(job) == expected, value


def test_re_shared():
    job = _cp_job(layers=2, streams=(0, 0))
    job.layers[1].cdm_group = 0
    job.layers[1].delta = 0
    job.layers[1].wf_neg = 1
    _port(_port(job, 0, 0, re_offset=4), 1, 1, re_offset=4)
    assert descriptor.validate(job) == 24
    job.ptrs_port[1].re_offset = 6
    assert descriptor.validate(job) == descriptor.ERR_NONE
    # one RE shared by ports of two streams is allowed
    job = _cp_job(layers=2, streams=(0, 1))
    job.layers[1].cdm_group = 0
    job.layers[1].delta = 0
    _port(_port(job, 0, 0, re_offset=4), 1, 1, re_offset=4)
    assert descriptor.validate(job) == descriptor.ERR_NONE


def test_take():
    job = _take(_port(_cp_job(streams=(0, 1)), 0, 0), 0, 1)
    assert descriptor.validate(job) == 25
    job = _take(_port(_port(_cp_job(streams=(0, 1)), 0, 0), 1, 1), 0, 1)
    assert descriptor.validate(job) == 25
    job = _take(_port(_port(_cp_job(streams=(0, 0)), 0, 0), 1, 1, re_offset=3), 0, 1)
    assert descriptor.validate(job) == descriptor.ERR_NONE
    # a take of a layer that is not in use is ignored
    job = _take(_port(_cp_job(layers=2), 0, 0), 3, 2)
    assert descriptor.validate(job) == descriptor.ERR_NONE


def test_pattern_and_allocation():
    for groups, samples in itertools.product(range(16), range(16)):
        job = _dfts_job(prb_count=4, groups=groups, samples=samples)
        expected = descriptor.ERR_NONE if (groups, samples) in descriptor.PTRS_DFTS_PATTERNS \
            else 26
        assert descriptor.validate(job) == expected, (groups, samples)
    for (groups, samples), needed in descriptor.PTRS_DFTS_PATTERNS.items():
        for prbs in (1, 2, 3, 4, 5):
            job = _dfts_job(prb_count=prbs, groups=groups, samples=samples)
            expected = descriptor.ERR_NONE if prbs >= needed else 27
            assert descriptor.validate(job) == expected, (groups, samples, prbs)
    assert descriptor.PTRS_DFTS_PATTERNS == {(2, 2): 1, (2, 4): 1, (4, 2): 1, (4, 4): 2, (8, 4): 4}


def test_lowest_ptrs_code_wins():
    job = _port(_cp_job(layers=1), 0, 0, freq_density=3, re_offset=1)
    job.ptrs_port[0].layer = 1
    assert descriptor.validate(job) == 18
    job.ptrs_port[0].layer = 0
    assert descriptor.validate(job) == 20
    # the rules before 17 still come first
    job.cov_group_log2 = 5
    assert descriptor.validate(job) == 14


def test_schema_defaults_and_raw_values():
    fields = {"layers": [{"stream": 0}, {"stream": 1, "cdm_group": 1}],
              "ptrs": {"ports": [{"layer": 1, "freq_density": 4, "time_density": 2,
                                  "re_offset": 3, "rb_offset": 1},
                                 {"layer": 0, "freq_density": 7, "time_density": 0,
                                  "re_offset": 15, "rb_offset": 7, "enable": 0}]}}
    job, _ = gen_cases.make_job(fields, {})
    assert job.ptrs_port[0] == descriptor.PtrsPort(1, 1, 4, 2, 3, 1)
    assert job.ptrs_port[1] == descriptor.PtrsPort(0, 0, 7, 0, 15, 7)
    assert [t.take for t in job.ptrs_take] == [0, 1, 0, 0]
    assert job.ptrs_take[1].port == 0
    fields["ptrs"]["take"] = [None, 0, 1, 3]
    job, _ = gen_cases.make_job(fields, {})
    assert [(t.take, t.port) for t in job.ptrs_take] == [(0, 0), (1, 0), (1, 1), (1, 3)]
    job, _ = gen_cases.make_job({"dfts": 1, "ptrs_dfts": {"enable": 1, "groups": 15,
                                                          "samples": 9, "time_density": 7,
                                                          "cover_index": 3, "nid": 65535}}, {})
    assert job.ptrs_dfts == descriptor.PtrsDfts(1, 15, 9, 7, 3)
    assert job.ptrs_nid == 65535
    assert descriptor.unpack(descriptor.pack(job)) == job
