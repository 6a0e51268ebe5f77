import json
import math
import pathlib

import numpy as np

import gen_cases
import model
import receiver
import receiver_fixed as rf

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def test_levels_follow_gray_mapping():
    # TS 38.211 section 5.1.4: 16QAM I level (1 - 2 b0)(2 - (1 - 2 b2))
    assert [v for v, _ in rf.levels(2)] == [1, 3, -1, -3]
    assert [v for v, _ in rf.levels(1)] == [1, -1]
    assert sorted(v for v, _ in rf.levels(4)) == list(range(-15, 16, 2))
    assert rf.levels(3)[0][0] == 3 and rf.levels(3)[1][0] == 1


def test_llr_fixed_against_exact():
    rng = np.random.default_rng(5)
    for qm in (1, 2, 4, 6, 8):
        n = 2000
        x = (rng.standard_normal(n) + 1j * rng.standard_normal(n)) * 0.6
        sinr = rng.uniform(0.5, 60, n)
        xr = np.round(x.real * 2 ** 12).astype(np.int64)
        xi = np.round(x.imag * 2 ** 12).astype(np.int64)
        sinr_q = np.round(sinr * 256).astype(np.int64)
        fixed = rf.llr_layer(xr, xi, sinr_q, qm)
        exact = receiver.llr_layer((xr + 1j * xi) / 2 ** 12, sinr_q / 256, qm)
        exact = np.clip(exact, -127, 127)
        # the gain mantissa is within 2^-12 of the exact gain, and the level units and the
        # final rounding add about one LSB
        bound = 1.0 + np.abs(exact) * 2.0 ** -11
        assert np.all(np.abs(fixed - exact) <= bound), qm


def test_dbq():
    for v in (1, 2, 3, 100, 255, 256, 257, 65535, 10 ** 9, 2 ** 47 - 1):
        assert abs(rf.dbq(v) / 256 - 10 * math.log10(v)) < 0.03
    assert rf.dbq(0) == -32768


def test_solve_against_numpy():
    rng = np.random.default_rng(9)
    for trial in range(40):
        na = int(rng.integers(1, 5))
        nl = int(rng.integers(1, na + 1))
        scale = 2.0 ** rng.integers(6, 14)
        h = (rng.standard_normal((na, nl)) + 1j * rng.standard_normal((na, nl))) * scale
        h = np.round(h)
        noise = (scale ** 2) * 10 ** (-rng.uniform(0, 3.5))
        r = np.zeros((na, na, 2), dtype=object)
        for a in range(na):
            r[a, a, 0] = max(1, int(round(noise / 64)))
        pairs = [[(int(h[a, l].real), int(h[a, l].imag)) for l in range(nl)] for a in range(na)]
        out = rf.solve(pairs, r, na, nl)
        a_mat = h @ h.conj().T + 64 * np.diag([float(r[a, a, 0]) for a in range(na)])
        x = np.linalg.solve(a_mat, h)
        beta = np.real(np.sum(np.conj(h) * x, axis=0))
        for l in range(nl):
            assert abs(out["beta"][l] / 2 ** 24 - beta[l]) < 2e-4 + 1e-3 * beta[l]
            w = np.array([complex(*out["w"][l][a]) for a in range(na)]) * 2.0 ** -out["e"][l]
            assert np.allclose(w, np.conj(x[:, l]), rtol=0, atol=2e-3 * np.abs(x[:, l]).max())


def test_zero_grid_without_loading_stays_finite():
    definition = json.loads((CASES / "zero_grid.json").read_text())
    definition["jobs"][0]["diag_load"] = 0
    memory, config, _ = gen_cases.build_case(definition)
    outcome = model.run(memory, config)
    record = outcome.records[0]
    assert record["sinr"][0] == -32768
    assert record["rsrp"][0] == -32768
    assert record["timing"][0] == 0
    assert record["cfo"][0] == 0
    data = outcome.llr.read(outcome.jobs[0].llr_base[0], record["bytes"][0])
    assert not any(data)


def test_reports_against_float():
    definition = json.loads((CASES / "cfo_three_positions.json").read_text())
    memory, config, _ = gen_cases.build_case(definition)
    outcome = model.run(memory, config)
    job = outcome.jobs[0]
    y = model.read_grid(memory, job)
    exact = receiver.run(job, y, model.coefficient_banks()[job.fir_bank])["report"]
    record = outcome.records[0]
    assert abs(record["sinr"][0] / 256 - exact["sinr"][0]) < 0.1
    assert abs(record["rsrp"][0] / 256 - exact["rsrp"][0]) < 0.1
    assert abs(record["timing"][0] - exact["timing"][0]) < 2
    assert abs(record["cfo"][0] - exact["cfo"][0]) < 3
    # the channel has 600 Hz and a 400 ns offset plus a 90 ns tap at -6 dB
    assert abs(record["cfo"][0] - 600) < 60
    assert 400 / 0.5086 < record["timing"][0] < 500 / 0.5086
