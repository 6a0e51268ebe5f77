import json
import pathlib

import pytest

import descriptor
import gen_cases
import model

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def _word(raw, offset):
    return int.from_bytes(raw[offset:offset + 4], "little")


def test_field_offsets():
    job = descriptor.Job(tag=0xDEADBEEF, slot_seq=0x1234, slot_number=19, end_of_slot=1,
                         irq=1, carrier_start=2199, prb_start=272, prb_count=273,
                         symbol_start=3, symbol_count=11, mapping_type_b=1, dmrs_type2=1,
                         double_symbol=1, additional_positions=1, typea_pos3=1, cdm_no_data=3,
                         cdm_scramble_en=1, dmrs_scale=0xBEEF, num_layers=4, num_antennas=4,
                         dfts=1, cov_group_log2=4, fir_bank=1, diag_load=0x87654321,
                         symbol_stride=13104, seq_stride=0x40, seq_base=0x1_2345_6780)
    job.grid_base = [0x1000 * (a + 1) + 4 for a in range(4)]
    job.llr_base = [0xABC_0000_0020 * (s + 1) for s in range(4)]
    for i, lay in enumerate(job.layers):
        lay.stream = 3 - i
        lay.qm = 8
        lay.cdm_group = 2
        lay.delta = 4
        lay.wf_neg = 1
        lay.wt_neg = 0
        lay.nscid = 1
        lay.nid0 = 0x1111 * (i + 1)
        lay.nid1 = 0xFFFF - i
    raw = descriptor.pack(job)
    assert len(raw) == 256
    assert _word(raw, 0x00) == 0xDEADBEEF
    assert _word(raw, 0x04) == 0x1234 | 19 << 16 | 1 << 24 | 1 << 25
    assert _word(raw, 0x08) == 2199 | 272 << 16
    assert _word(raw, 0x0C) == 273 | 3 << 16 | 11 << 24 | 1 << 28
    assert _word(raw, 0x10) == 1 | 1 << 1 | 1 << 2 | 1 << 4 | 3 << 5 | 1 << 7 | 0xBEEF << 16
    assert _word(raw, 0x14) == 4 | 4 << 4 | 1 << 8 | 4 << 9 | 1 << 13
    assert _word(raw, 0x18) == 0x87654321
    for i in range(4):
        assert _word(raw, 0x20 + 8 * i) == (3 - i) | 8 << 4 | 2 << 8 | 4 << 10 | 1 << 16 | 1 << 18
        assert _word(raw, 0x24 + 8 * i) == (0x1111 * (i + 1)) | (0xFFFF - i) << 16
        assert int.from_bytes(raw[0x40 + 8 * i:0x48 + 8 * i], "little") == job.grid_base[i]
        assert int.from_bytes(raw[0x70 + 8 * i:0x78 + 8 * i], "little") == job.llr_base[i]
    assert _word(raw, 0x60) == 13104
    assert _word(raw, 0x64) == 0x40
    assert int.from_bytes(raw[0x68:0x70], "little") == 0x1_2345_6780
    assert raw[0x90:] == bytes(0x70)
    again = descriptor.unpack(raw)
    assert descriptor.pack(again) == raw
    assert again == job


def test_record_offsets():
    record = {"tag": 0xCAFE, "status": 3, "error": 16, "ring_index": 0x8001, "slot_seq": 77,
              "end_of_slot": 1, "job_cycles": 0x12345, "bytes": [1, 2, 3, 4],
              "sinr": [-1, 2, 3, 4], "rsrp": [5, -6, 7, 8], "timing": [9, 10, -11, 12],
              "cfo": [13, 14, 15, -16]}
    raw = descriptor.pack_record(record)
    assert len(raw) == 64
    assert _word(raw, 0x00) == 0xCAFE
    assert _word(raw, 0x04) == 3 | 16 << 8 | 0x8001 << 16
    assert _word(raw, 0x08) == 77 | 1 << 16
    assert _word(raw, 0x0C) == 0x12345
    assert [_word(raw, 0x10 + 4 * s) for s in range(4)] == [1, 2, 3, 4]
    assert _word(raw, 0x20) == 0xFFFF | 5 << 16
    assert _word(raw, 0x28 + 4) == 10 | 14 << 16
    assert _word(raw, 0x38 + 4) == 12 | 0xFFF0 << 16
    assert descriptor.unpack_record(raw) == record


def _base_job():
    job = descriptor.Job(carrier_start=4, prb_start=8, prb_count=2, num_antennas=2,
                         slot_number=1, symbol_stride=13104)
    job.grid_base = [0x100000, 0x200000, 0, 0]
    job.llr_base = [0x800000, 0, 0, 0]
    return job


def test_valid_baseline():
    assert descriptor.validate(_base_job()) == descriptor.ERR_NONE


def _with(**changes):
    job = _base_job()
    for key, value in changes.items():
        if key.startswith("layer"):
            index = int(key[5])
            for name, v in value.items():
                setattr(job.layers[index], name, v)
        else:
            setattr(job, key, value)
    return job


RULES = [
    (1, dict(slot_number=20)),
    (2, dict(carrier_start=2200)),
    (3, dict(prb_start=270, prb_count=4)),
    (3, dict(prb_count=0)),
    (4, dict(symbol_start=10, symbol_count=5)),
    (4, dict(symbol_count=0)),
    (5, dict(typea_pos3=1, additional_positions=3)),
    (5, dict(double_symbol=1, additional_positions=2)),
    (5, dict(mapping_type_b=0, symbol_start=0, symbol_count=3)),
    (5, dict(mapping_type_b=1, symbol_start=4, symbol_count=1, cdm_no_data=2)),
    (6, dict(num_layers=3)),
    (6, dict(num_antennas=5, num_layers=1)),
    (6, dict(num_layers=0)),
    (7, dict(layer0=dict(qm=3))),
    (8, dict(num_layers=2, layer1=dict(qm=4, cdm_group=1, delta=1))),
    (9, dict(layer0=dict(cdm_group=1, delta=1), cdm_no_data=1)),
    (9, dict(layer0=dict(delta=1))),
    (9, dict(cdm_no_data=3)),
    (9, dict(dmrs_type2=1, layer0=dict(cdm_group=1, delta=1))),
    (10, dict(layer0=dict(qm=1))),
    (11, dict(dfts=1, num_layers=2, layer1=dict(stream=1, cdm_group=1, delta=1))),
    (12, dict(dfts=1, cdm_no_data=1)),
    (12, dict(dfts=1, dmrs_type2=1)),
    (13, dict(dfts=1, prb_count=7)),
    (14, dict(cov_group_log2=5)),
    (15, dict(grid_base=[0x100002, 0x200000, 0, 0])),
    (15, dict(symbol_stride=13106)),
    (15, dict(dfts=1, seq_base=0x1002)),
    (16, dict(llr_base=[0x800010, 0, 0, 0])),
]


@pytest.mark.parametrize("code,changes", RULES)
def test_validation_rule(code, changes):
    assert descriptor.validate(_with(**changes)) == code


def test_unused_fields_are_not_checked():
    # antenna 2 and stream 1 are not in use, so their alignment does not matter
    job = _with(grid_base=[0x100000, 0x200000, 0x3, 0], llr_base=[0x800000, 0x11, 0, 0])
    assert descriptor.validate(job) == descriptor.ERR_NONE
    job = _with(layer2=dict(qm=3))
    assert descriptor.validate(job) == descriptor.ERR_NONE


def test_lowest_code_wins():
    job = _with(prb_count=0, cov_group_log2=7, llr_base=[1, 0, 0, 0])
    assert descriptor.validate(job) == 3
    job = _with(layer0=dict(qm=1, delta=1))
    assert descriptor.validate(job) == 9


def test_invalid_case_covers_every_code():
    definition = json.loads((CASES / "invalid_every_code.json").read_text())
    memory, config, _ = gen_cases.build_case(definition)
    outcome = model.run(memory, config)
    codes = {r["error"] for r in outcome.records if r["status"] == descriptor.STATUS_INVALID}
    assert codes == set(range(1, 17))
    for index, r in enumerate(outcome.records):
        if r["status"] == descriptor.STATUS_INVALID:
            assert r["bytes"] == [0, 0, 0, 0]
            assert all(region[0] != index for region in outcome.regions)
            for key in ("sinr", "rsrp", "timing", "cfo"):
                assert r[key] == [0, 0, 0, 0]
