import json
import pathlib

import numpy as np
import pytest

import channel
import gen_cases
import layout
import model
import receiver

ACCURACY = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "accuracy"


def _load(name):
    return json.loads((ACCURACY / f"{name}.json").read_text())


def _simulate(definition, snr_db, timing_scale=1.0):
    fields = dict(definition["jobs"][0])
    fields["channel"] = dict(fields["channel"], snr_db=snr_db)
    if timing_scale != 1.0:
        fields["channel"]["timing_ns"] = [t * timing_scale for t in fields["channel"]["timing_ns"]]
    job, merged = gen_cases.make_job(fields, {})
    cfg = channel.ChannelConfig.from_dict(merged["channel"])
    seed = definition["seed"] * 100 + int(snr_db)
    y, bits, _, _ = channel.receive(job, cfg, seed)
    gi, gq = channel.quantize(y)
    x, _ = channel.transmit(job, np.random.default_rng(seed))
    return job, gi + 1j * gq, bits, x


def _measure(job, y, x, mode):
    """Post-equalization SINR per layer in dB, measured against the sent symbols, and LLRs."""
    result = receiver.run(job, y, model.coefficient_banks()[job.fir_bank], mode=mode)
    lay = result["layout"]
    error = np.zeros(job.num_layers)
    power = np.zeros(job.num_layers)
    soft = [[] for _ in range(job.num_layers)]
    for sym in lay.data_symbols():
        ks = layout.data_subcarriers(job, lay, sym)
        if mode == "fixed":
            xr, xi, _ = result["equalized"][sym.index]
            xe = (xr + 1j * xi) / 2 ** 12
        else:
            xe, _ = result["equalized"][sym.index]
        for layer in range(job.num_layers):
            error[layer] += np.sum(np.abs(xe[layer] - x[layer, sym.index, ks]) ** 2)
            power[layer] += np.sum(np.abs(x[layer, sym.index, ks]) ** 2)
            soft[layer].append(np.asarray(result["llr"][sym.index][layer]).ravel())
    sinr_db = 10 * np.log10(power / error)
    return sinr_db, [np.concatenate(s) for s in soft]


NAMES = ["two_layers", "four_layers", "four_layers_qpsk", "four_layers_16qam"]
CASES = [(name, snr) for name in NAMES for snr in _load(name)["snr_db"]]


@pytest.mark.parametrize("name,snr_db", CASES)
def test_fixed_against_float(name, snr_db):
    definition = _load(name)
    assert snr_db in definition["snr_db"]
    job, y, bits, x = _simulate(definition, snr_db)
    float_sinr, float_soft = _measure(job, y, x, "float")
    fixed_sinr, fixed_soft = _measure(job, y, x, "fixed")
    assert np.all(np.abs(fixed_sinr - float_sinr) <= 0.5), (float_sinr, fixed_sinr)
    for layer in range(job.num_layers):
        raw_ber = np.mean((float_soft[layer] < 0) != (bits[layer] == 1))
        if raw_ber < 0.01:
            agree = np.mean((fixed_soft[layer] < 0) == (float_soft[layer] < 0))
            assert agree >= 0.995, (layer, raw_ber, agree)


@pytest.mark.parametrize("name", ["four_layers_qpsk", "four_layers_16qam"])
def test_four_layer_points_below_the_ber_limit(name):
    # these definitions exist to put four-layer bits under the sign-agreement criterion
    definition = _load(name)
    held = 0
    for snr_db in definition["snr_db"]:
        job, y, bits, x = _simulate(definition, snr_db)
        _, soft = _measure(job, y, x, "float")
        held += sum(np.mean((soft[layer] < 0) != (bits[layer] == 1)) < 0.01
                    for layer in range(job.num_layers))
    assert held >= job.num_layers, held


@pytest.mark.parametrize("mode", ["float", "fixed"])
def test_shared_cdm_group_with_timing_offset(mode):
    # ramp removal ahead of despreading keeps CDM partners apart at 1 us
    definition = _load("two_layers_shared_group_1us")
    job, y, _, x = _simulate(definition, 30)
    with_offset, _ = _measure(job, y, x, mode)
    job, y, _, x = _simulate(definition, 30, timing_scale=0.0)
    without_offset, _ = _measure(job, y, x, mode)
    assert np.all(without_offset - with_offset <= 1.0), (with_offset, without_offset)


def test_float_model_decodes_the_transmitted_bits():
    definition = _load("two_layers")
    job, y, bits, x = _simulate(definition, 30)
    sinr_db, soft = _measure(job, y, x, "float")
    assert np.all(sinr_db > 25), sinr_db
    for layer in range(job.num_layers):
        assert np.mean((soft[layer] < 0) != (bits[layer] == 1)) < 1e-3


def test_double_symbol_cfo_against_sent_symbols():
    # pairs {3, 4} and {10, 11} at 500 Hz: timing a pair from its first symbol instead of
    # its midpoint would leave a floor near -25 dB on the symbols between the pairs
    definition = json.loads((ACCURACY.parent / "double_symbol_cfo.json").read_text())
    memory, config, seed = gen_cases.build_case(definition)
    outcome = model.run(memory, config)
    for index, fields in enumerate(definition["jobs"]):
        job = outcome.jobs[index]
        cfg = channel.ChannelConfig.from_dict(fields["channel"])
        x, _ = channel.transmit(job, np.random.default_rng(seed * 1000 + index))
        result = outcome.details[index]
        lay = result["layout"]
        for sym in lay.data_symbols():
            ks = layout.data_subcarriers(job, lay, sym)
            xr, xi, _ = result["equalized"][sym.index]
            error = np.mean(np.abs((xr[0] + 1j * xi[0]) / 2 ** 12 - x[0, sym.index, ks]) ** 2)
            assert 10 * np.log10(1 / error) > cfg.snr_db - 8, (index, sym.index)
