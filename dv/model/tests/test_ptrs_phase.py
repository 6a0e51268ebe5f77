import json
import pathlib

import numpy as np
import pytest

import channel
import descriptor
import fixedpoint as fx
import gen_cases
import layout
import model
import receiver
import receiver_fixed

ACCURACY = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "accuracy"


def _simulate(fields, seed):
    job, merged = gen_cases.make_job(fields, {})
    assert descriptor.validate(job) == descriptor.ERR_NONE
    cfg = channel.ChannelConfig.from_dict(merged["channel"])
    y, bits, _, phase = channel.receive(job, cfg, seed)
    gi, gq = channel.quantize(y)
    x, _ = channel.transmit(job, np.random.default_rng(seed))
    return job, gi + 1j * gq, bits, x, phase


def _run(job, y, kind):
    coefficients = model.coefficient_banks()[job.fir_bank]
    if kind == "fixed":
        return receiver_fixed.run(job, y, coefficients)
    return receiver.run(job, y, coefficients, cpe_correction=kind == "float")


def _equalized(result, sym):
    # the fixed-point model keeps Q3.12 parts and the sinr, the float model x and the sinr
    entry = result["equalized"][sym.index]
    if len(entry) == 3:
        return (entry[0] + 1j * entry[1]) / 2 ** 12
    return entry[0]


def _measure(job, result, x, bits):
    """SINR in dB against the sent symbols, raw BER and residual phase per data symbol."""
    lay = result["layout"]
    error = np.zeros(job.num_layers)
    power = np.zeros(job.num_layers)
    wrong = np.zeros(job.num_layers)
    residual = {}
    for sym in lay.data_symbols():
        ks = layout.data_subcarriers(job, lay, sym)
        keep = receiver_fixed.stream_masks(job, lay, sym, ks)
        xe = _equalized(result, sym)
        residual[sym.index] = []
        for layer in range(job.num_layers):
            sent = x[layer, sym.index, ks[keep[layer]]]
            got = xe[layer][keep[layer]]
            error[layer] += np.sum(np.abs(got - sent) ** 2)
            power[layer] += np.sum(np.abs(sent) ** 2)
            residual[sym.index].append(np.angle(np.sum(got * np.conj(sent))))
    for layer in range(job.num_layers):
        soft = np.concatenate([np.asarray(result["llr"][s.index][layer]).ravel()
                               for s in lay.data_symbols()])
        assert len(soft) == len(bits[layer])
        wrong[layer] = np.sum((soft < 0) != (bits[layer] == 1))
    return 10 * np.log10(power / error), wrong, residual


@pytest.mark.parametrize("name", ["ptrs_two_layers", "ptrs_four_layers"])
def test_phase_noise_correction(name):
    # the raw BER ratio is taken over every point and layer under the BER limit, as in the
    # accuracy check, because the channel's own error floor varies from draw to draw
    definition = json.loads((ACCURACY / f"{name}.json").read_text())
    corrected = 0
    uncorrected = 0
    held = 0
    for snr_db in definition["snr_db"]:
        fields = dict(definition["jobs"][0])
        fields["channel"] = dict(fields["channel"], snr_db=snr_db)
        assert fields["channel"]["phase"] == {"kind": "uniform", "max_rad": 0.2}
        job, y, bits, x, _ = _simulate(fields, definition["seed"] * 100 + snr_db)
        streams = job.streams()
        assert len(job.ptrs_ports()) == len(streams)
        assert {job.port_stream(p) for p in job.ptrs_ports()} == set(streams)
        fixed_sinr, _, _ = _measure(job, _run(job, y, "fixed"), x, bits)
        float_sinr, float_wrong, _ = _measure(job, _run(job, y, "float"), x, bits)
        _, plain_wrong, _ = _measure(job, _run(job, y, "uncorrected"), x, bits)
        assert np.all(np.abs(fixed_sinr - float_sinr) <= 0.5), (snr_db, fixed_sinr, float_sinr)
        for layer in range(job.num_layers):
            if float_wrong[layer] < 0.01 * len(bits[layer]):
                held += 1
                corrected += float_wrong[layer]
                uncorrected += plain_wrong[layer]
    assert held >= len(definition["jobs"][0]["layers"])
    assert uncorrected >= 10 * max(corrected, 1), (uncorrected, corrected)


DRIFT_CASES = [
    # DMRS at 2, 5, 8 and 11 with L = 2, and at 2 and 11 with L = 4
    ("four_positions_l2", {"additional_positions": 3}, 2),
    ("two_positions_l4", {"additional_positions": 1}, 4),
    # one position has no CFO estimate, so only the PT-RS can follow the drift
    ("one_position_l2", {"additional_positions": 0}, 2),
]


def _drift_fields(extra, time_density, phase):
    fields = {"carrier_start": 20, "prb_start": 30, "prb_count": 12, "num_antennas": 2,
              "slot_number": 5,
              "layers": [{"qm": 4, "stream": 0, "nid0": 300}],
              "ptrs": {"ports": [{"layer": 0, "freq_density": 2, "time_density": time_density,
                                  "re_offset": 2, "rb_offset": 1}]},
              "channel": {"snr_db": 30, "delays_ns": [0, 50], "powers_db": [0, -6],
                          "phase": phase}}
    fields.update(extra)
    return fields


@pytest.mark.parametrize("name,extra,time_density", DRIFT_CASES)
def test_drift_is_interpolated(name, extra, time_density):
    fields = _drift_fields(extra, time_density, {"kind": "drift", "rad_per_symbol": 0.1})
    job, y, bits, x, _ = _simulate(fields, 4242)
    lay = layout.build(job)
    assert [p for p in lay.positions] == {3: [2, 5, 8, 11], 1: [2, 11], 0: [2]}[
        extra["additional_positions"]]
    fixed = _run(job, y, "fixed")
    _, wrong, residual = _measure(job, fixed, x, bits)
    _, _, plain = _measure(job, _run(job, y, "uncorrected"), x, bits)
    assert wrong[0] == 0
    for sym in lay.data_symbols():
        points = receiver_fixed.reference_points(lay, 0, sym.position)
        # beyond the outermost reference point the CPE is held, so the drift shows there
        beyond = max(points[0] - sym.index, sym.index - points[-1], 0)
        assert abs(residual[sym.index][0]) < 0.03 + 0.1 * beyond, (sym.index, residual)
    if name == "one_position_l2":
        assert abs(plain[13][0]) > 1.0
        assert abs(residual[13][0]) < 0.15


def test_measured_cpe_follows_the_phase():
    fields = _drift_fields({"additional_positions": 0}, 1, {"kind": "uniform", "max_rad": 0.2})
    job, y, _, _, phase = _simulate(fields, 99)
    fixed = _run(job, y, "fixed")
    floating = _run(job, y, "float")
    truth = np.angle(phase[0] / phase[0, 2])
    measured = fixed["cpe"][0]
    assert sorted(measured) == [0, 1] + list(range(3, 14))
    for t, value in measured.items():
        assert abs(value * 2 * np.pi / 2 ** 16 - truth[t]) < 0.03, (t, value, truth[t])
        assert abs(value / 2 ** 16 - floating["cpe"][0][t]) < 2e-3


def test_one_prb_port():
    for density in (2, 4):
        fields = _drift_fields({"prb_start": 272, "prb_count": 1, "carrier_start": 7}, 1,
                               {"kind": "uniform", "max_rad": 0.2})
        fields["ptrs"]["ports"][0].update(freq_density=density, rb_offset=0)
        job, y, bits, x, phase = _simulate(fields, 17)
        assert layout.ptrs_prbs(job, 0) == [0]
        assert model.stream_bytes(job)[0] == 4 * (13 * 12 - 13)
        fixed = _run(job, y, "fixed")
        sinr, wrong, residual = _measure(job, fixed, x, bits)
        _, plain_wrong, plain = _measure(job, _run(job, y, "uncorrected"), x, bits)
        # one PT-RS RE per symbol still measures the phase, only with more noise
        truth = np.angle(phase[0] / phase[0, 2])
        for t, value in fixed["cpe"][0].items():
            assert abs(value * 2 * np.pi / 2 ** 16 - truth[t]) < 0.15, (t, value, truth[t])
        assert max(abs(r[0]) for r in residual.values()) < 0.15
        assert max(abs(r[0]) for r in plain.values()) > 0.15


def test_zero_grid_gives_zero_cpe():
    fields = _drift_fields({}, 1, None)
    job, _ = gen_cases.make_job(fields, {})
    y = np.zeros((job.num_antennas, 14, 12 * 273), dtype=np.complex128)
    result = _run(job, y, "fixed")
    assert set(result["cpe"][0].values()) == {0}
    for values in result["llr"].values():
        assert not np.any(values[0])


def test_interpolation_rules():
    job, _ = gen_cases.make_job(_drift_fields({"additional_positions": 0}, 4, None), {})
    lay = layout.build(job)
    assert lay.ptrs_symbols[0] == [0, 6, 10]
    symbols = {s.index: s for s in lay.symbols}
    assert receiver_fixed.reference_points(lay, 0, 0) == [0, 2, 6, 10]

    def at(index, measured):
        return receiver_fixed.interpolate(lay, 0, measured, symbols[index])

    measured = {0: 1000, 6: 4000, 10: -32000}
    assert at(1, measured) == 500
    assert at(3, measured) == fx.signed16(receiver_fixed.rnd(4000 * 8192, 15))
    assert at(6, measured) == 4000
    # from 4000 to -32000 the short way passes half a turn
    d = fx.signed16(-32000 - 4000)
    assert d == 29536
    assert at(8, measured) == fx.signed16(4000 + receiver_fixed.rnd(d * 16384, 15))
    assert at(13, measured) == -32000
    # exactly half a turn goes the negative way
    assert at(8, {0: 0, 6: 0, 10: -32768}) == -16384
    assert at(8, {0: 0, 6: -16384, 10: 16384}) == -32768
    for (num, den), value in receiver_fixed.FRACTION.items():
        assert value == int(np.floor(2 ** 15 * num / den + 0.5))
    assert min(receiver_fixed.FRACTION) == (1, 2) and max(receiver_fixed.FRACTION) == (12, 13)


def test_disabled_ports_change_nothing():
    plain = {"prb_count": 6, "num_antennas": 2, "layers": [{"qm": 4}, {"qm": 4, "stream": 1,
                                                                        "cdm_group": 1}],
             "channel": {"snr_db": 20}}
    junk = dict(plain, ptrs={"ports": [{"layer": 3, "freq_density": 7, "time_density": 0,
                                        "re_offset": 15, "rb_offset": 7, "enable": 0}],
                             "take": [None, None, 0, 1]})
    outcomes = []
    for fields in (plain, junk):
        memory, config, _ = gen_cases.build_case({"seed": 3, "jobs": [fields]})
        outcomes.append(model.run(memory, config))
    assert outcomes[1].jobs[0].ptrs_port[0].freq_density == 7
    assert outcomes[0].records == outcomes[1].records
    assert list(outcomes[0].llr.lines(True)) == list(outcomes[1].llr.lines(True))
