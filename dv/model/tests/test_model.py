import json
import pathlib

import numpy as np
from py3gpp.nrPRBS import nrPRBS

import descriptor
import gen_cases
import model

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def _run(name):
    definition = json.loads((CASES / f"{name}.json").read_text())
    memory, config, _ = gen_cases.build_case(definition)
    return model.run(memory, config)


def test_zero_grid_gives_zero_llrs():
    outcome = _run("zero_grid")
    record = outcome.records[0]
    assert record["status"] == descriptor.STATUS_OK
    job = outcome.jobs[0]
    data = outcome.llr.read(job.llr_base[0], record["bytes"][0])
    assert len(data) == record["bytes"][0] > 0
    assert not any(data)


def _job(**changes):
    job = descriptor.Job(carrier_start=17, prb_start=3, prb_count=5, num_antennas=1,
                         slot_number=6)
    for key, value in changes.items():
        setattr(job, key, value)
    return job


def test_stream_bytes():
    # type A, positions 2 and 11, no data in DMRS symbols: 12 data symbols
    job = _job(additional_positions=1)
    job.layers[0].qm = 6
    assert model.stream_bytes(job) == [12 * 60 * 6, 0, 0, 0]
    # type 1 with one CDM group without data: half of each DMRS symbol carries data
    job = _job(additional_positions=1, cdm_no_data=1)
    assert model.stream_bytes(job) == [(12 * 60 + 2 * 30) * 2, 0, 0, 0]
    # type 2, two of three groups without data: a third of each DMRS symbol
    job = _job(dmrs_type2=1, cdm_no_data=2)
    assert model.stream_bytes(job) == [(13 * 60 + 20) * 2, 0, 0, 0]
    # two layers on stream 2 and one on stream 0, mapping B over 7 symbols, double DMRS
    job = _job(mapping_type_b=1, symbol_start=7, symbol_count=7, double_symbol=1,
               num_layers=3, num_antennas=4)
    job.layers[0].stream = 2
    job.layers[1].stream = 2
    job.layers[2].stream = 0
    job.layers[2].qm = 4
    assert model.stream_bytes(job) == [5 * 60 * 4, 0, 5 * 60 * 2 * 2, 0]


def test_pilots_against_py3gpp():
    job = _job(additional_positions=1)
    job.layers[0].nid0 = 1234
    job.layers[0].qm = 2
    transfers = [t for t in model.pilot_stream(0, job)]
    # two passes over symbols 2 and 11, every subcarrier of 5 PRBs
    assert len(transfers) == 2 * 2 * 60
    for symbol in (2, 11):
        cinit = (2 ** 17 * (14 * 6 + symbol + 1) * (2 * 1234 + 1) + 2 * 1234) % 2 ** 31
        first = 6 * (17 + 3)
        bits = np.asarray(nrPRBS(cinit, 2 * (first + 30)), dtype=np.int64)[2 * first:]
        lines = [t for t in transfers[:120] if t[1] == symbol]
        assert len(lines) == 60
        for index, t in enumerate(lines):
            assert t[2] == 36 + index
            if index % 2:
                assert t[4] == 0
            else:
                m = index // 2
                assert t[4] == 4 + 2 * bits[2 * m] + bits[2 * m + 1]
            assert t[5:] == (0, 0, 0)
    assert transfers[:120] == transfers[120:]


def test_cover_codes():
    job = _job(double_symbol=1, num_layers=2, num_antennas=2)
    job.layers[1].wf_neg = 1
    job.layers[1].wt_neg = 1
    transfers = model.pilot_stream(0, job)
    for t in transfers:
        _, symbol, k, second, c0, c1 = t[:6]
        if c0 == 0:
            assert c1 == 0
            continue
        kprime = (k % 12) // 2 % 2
        flip = kprime ^ second
        assert c1 == (c0 ^ (3 if flip else 0))
