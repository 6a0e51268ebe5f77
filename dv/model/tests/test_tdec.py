import math

import numpy as np
import pytest

import channel
import descriptor
import fixedpoint as fx
import gen_cases
import layout
import model
import receiver
import tdec

SMOOTH = [n for n in range(1, 271) if descriptor.is_dft_size(n)]
QM_LEVELS = {2: 2, 4: 4, 6: 8, 8: 16}


def _qam(rng, count, qm):
    side = QM_LEVELS[qm]
    levels = 2 * np.arange(side) - side + 1
    x = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    return x / np.sqrt(np.mean(np.abs(levels) ** 2) * 2)


def _q12(x):
    return (np.round(x.real * 2 ** 12).astype(np.int64),
            np.round(x.imag * 2 ** 12).astype(np.int64))


def test_smooth_sizes():
    products = {2 ** a * 3 ** b * 5 ** c for a in range(9) for b in range(6) for c in range(4)}
    assert SMOOTH == sorted(p for p in products if p <= 270)
    for prbs in range(1, 271):
        exponents = tdec.factor(prbs)
        if exponents is None:
            assert prbs not in SMOOTH
        else:
            a, b, c = exponents
            assert 2 ** a * 3 ** b * 5 ** c == prbs


@pytest.mark.parametrize("prbs", SMOOTH)
def test_idft_against_numpy(prbs):
    rng = np.random.default_rng(prbs)
    size = 12 * prbs
    for qm in QM_LEVELS:
        for _ in range(2):
            xr, xi = _q12(_qam(rng, size, qm))
            yr, yi = tdec.idft(xr, xi)
            exact = np.fft.ifft(xr + 1j * xi) * np.sqrt(size)
            error = np.mean(np.abs(yr + 1j * yi - exact) ** 2) / 2 ** 24
            assert 10 * np.log10(error) < -55, (prbs, qm, 10 * np.log10(error))


def _literal_idft(xr, xi):
    """The stage formulas read one sample at a time, as a cross-check of the array form."""
    size = len(xr)
    prbs = size // 12
    a, b, c = tdec.factor(prbs)
    radices = [4] + [4] * (a // 2) + [2] * (a % 2) + [3] * b + [5] * c + [3]
    u = int(math.floor(2 ** 32 / size + 0.5))
    d = [(2 * int(r), 2 * int(i)) for r, i in zip(xr, xi)]
    roots = {2: [(1 << 16, 0), (-(1 << 16), 0)],
             4: [(1 << 16, 0), (0, 1 << 16), (-(1 << 16), 0), (0, -(1 << 16))],
             3: [(1 << 16, 0), (-(1 << 15), tdec.K3), (-(1 << 15), -tdec.K3)],
             5: [(1 << 16, 0), (tdec.C1, tdec.S1), (tdec.C2, tdec.S2), (tdec.C2, -tdec.S2),
                 (tdec.C1, -tdec.S1)]}
    stride = 1
    for radix in radices:
        length = size // (stride * radix)
        v = (stride * u) % 2 ** 32
        for base in range(0, size, radix * length):
            for j in range(length):
                x = [d[base + r * length + j] for r in range(radix)]
                for m in range(radix):
                    # exact sum of x_r times the Q1.16 root of unity of r * m
                    re = 0
                    im = 0
                    for r in range(radix):
                        wr, wi = roots[radix][(r * m) % radix]
                        re += x[r][0] * wr - x[r][1] * wi
                        im += x[r][0] * wi + x[r][1] * wr
                    y = (fx.sat(fx.rnd(re, 17), 18), fx.sat(fx.rnd(im, 17), 18))
                    theta = (m * j * v) % 2 ** 32
                    i = ((theta + 2 ** 19) >> 20) % 4096
                    cos = _table_sine((i + 1024) % 4096)
                    sin = _table_sine(i)
                    d[base + m * length + j] = (
                        fx.sat(fx.rnd(y[0] * cos - y[1] * sin, 16), 18),
                        fx.sat(fx.rnd(y[1] * cos + y[0] * sin, 16), 18))
        stride *= radix
    gain = int(math.floor(2 ** 15 * 2 ** len(radices) / math.sqrt(size) + 0.5))
    out = [None] * size
    for t in range(size):
        n = 0
        rest = t
        weight = 1
        length = size
        for radix in radices:
            length //= radix
            n += (rest // length) * weight
            rest %= length
            weight *= radix
        out[n] = (fx.sat(fx.rnd(d[t][0] * gain, 16), 16), fx.sat(fx.rnd(d[t][1] * gain, 16), 16))
    return np.array([o[0] for o in out]), np.array([o[1] for o in out])


def _table_sine(i):
    k = i % 1024
    value = int(math.floor(2 ** 16 * math.sin(math.pi * k / 2048) + 0.5))
    mirror = int(math.floor(2 ** 16 * math.sin(math.pi * (1024 - k) / 2048) + 0.5))
    return [value, mirror, -value, -mirror][i >> 10]


@pytest.mark.parametrize("prbs", [1, 2, 3, 4, 5, 8, 10, 30])
def test_idft_against_literal_stages(prbs):
    # the literal form rounds every output by 17 bits; where all roots are 0 or +-2^16
    # (radix 2 and 4, and every y0) that equals rnd(., 1) of the plain sum
    rng = np.random.default_rng(100 + prbs)
    size = 12 * prbs
    for scale in (2 ** 12, 2 ** 14, 2 ** 15):
        xr = np.clip(np.round(rng.standard_normal(size) * scale), -32768, 32767).astype(np.int64)
        xi = np.clip(np.round(rng.standard_normal(size) * scale), -32768, 32767).astype(np.int64)
        yr, yi = tdec.idft(xr, xi)
        lr, li = _literal_idft(xr, xi)
        assert np.array_equal(yr, lr) and np.array_equal(yi, li), (prbs, scale)


def test_constants_and_tables():
    for value, exact in ((tdec.K3, math.sqrt(3) / 2), (tdec.C1, math.cos(2 * math.pi / 5)),
                         (tdec.C2, math.cos(4 * math.pi / 5)), (tdec.S1, math.sin(2 * math.pi / 5)),
                         (tdec.S2, math.sin(4 * math.pi / 5))):
        assert value == round(2 ** 16 * exact)
    assert tdec.TWIDDLE_TABLE[0] == 0 and tdec.TWIDDLE_TABLE[1024] == 1 << 16
    cos, sin = tdec.twiddle(np.array([0, 1 << 30, 1 << 31, 3 << 30, (1 << 32) - 1]))
    assert list(cos) == [1 << 16, 0, -(1 << 16), 0, 1 << 16]
    assert list(sin) == [0, 1 << 16, 0, -(1 << 16), 0]
    theta = np.arange(0, 1 << 32, 9973 * 4099, dtype=np.int64)
    cos, sin = tdec.twiddle(theta)
    exact = np.exp(2j * np.pi * theta / 2 ** 32)
    assert np.max(np.abs((cos + 1j * sin) / 2 ** 16 - exact)) < 2 * np.pi / 4096
    for prbs in SMOOTH:
        assert 0 < tdec.output_gain(prbs) < 1 << 17
        assert 0 < tdec.twiddle_step(12 * prbs) < 1 << 32


def test_full_scale_constant_saturates():
    # a constant input puts all energy into sample 0, far beyond 16 bits
    for prbs in (1, 6, 270):
        size = 12 * prbs
        xr = np.full(size, 32767)
        xi = np.full(size, -32768)
        yr, yi = tdec.idft(xr, xi)
        exact = np.fft.ifft(xr + 1j * xi) * np.sqrt(size)
        assert np.array_equal(yr, np.clip(np.round(exact.real), -32768, 32767))
        assert np.array_equal(yi, np.clip(np.round(exact.imag), -32768, 32767))


def test_unsupported_size():
    with pytest.raises(ValueError):
        tdec.idft(np.zeros(12 * 7, dtype=np.int64), np.zeros(12 * 7, dtype=np.int64))


DFTS_JOBS = {
    "bpsk": {"carrier_start": 6, "prb_start": 10, "prb_count": 30, "dfts": 1,
             "additional_positions": 1, "num_antennas": 2, "slot_number": 2,
             "layers": [{"qm": 1, "nid0": 3}],
             "channel": {"delays_ns": [0, 150, 400], "powers_db": [0, -4, -9],
                         "timing_ns": 250, "cfo_hz": 300}},
    "qpsk": {"carrier_start": 6, "prb_start": 40, "prb_count": 45, "dfts": 1,
             "mapping_type_b": 1, "symbol_start": 2, "symbol_count": 10,
             "additional_positions": 1, "num_antennas": 4, "slot_number": 5,
             "layers": [{"qm": 2, "nid0": 7}],
             "channel": {"delays_ns": [0, 90, 300], "powers_db": [0, -3, -8],
                         "timing_ns": -200, "cfo_hz": -400}},
}


def _dfts_run(name, snr_db):
    fields = dict(DFTS_JOBS[name])
    fields["channel"] = dict(fields["channel"], snr_db=snr_db)
    job, merged = gen_cases.make_job(fields, {})
    assert descriptor.validate(job) == descriptor.ERR_NONE
    lay = layout.build(job)
    seed = 7000 + 10 * len(name) + snr_db
    images = channel.sequence_image(job, len(lay.dmrs_symbols()), seed)
    sequences = channel.sequence_values(images)
    cfg = channel.ChannelConfig.from_dict(merged["channel"])
    y, bits, _, _ = channel.receive(job, cfg, seed, sequences)
    gi, gq = channel.quantize(y)
    sent, _ = channel.transmit(job, np.random.default_rng(seed), sequences)
    coefficients = model.coefficient_banks()[job.fir_bank]
    outcome = {}
    for mode in ("float", "fixed"):
        result = receiver.run(job, gi + 1j * gq, coefficients, sequences, mode=mode)
        error = 0.0
        power = 0.0
        soft = []
        for sym in lay.data_symbols():
            ks = layout.data_subcarriers(job, lay, sym)
            symbols = np.fft.ifft(sent[0, sym.index, ks]) * np.sqrt(len(ks))
            if mode == "fixed":
                xr, xi, _ = result["equalized"][sym.index]
                xe = (xr[0] + 1j * xi[0]) / 2 ** 12
            else:
                xe = result["equalized"][sym.index][0][0]
            error += np.sum(np.abs(xe - symbols) ** 2)
            power += np.sum(np.abs(symbols) ** 2)
            soft.append(np.asarray(result["llr"][sym.index][0]).ravel())
        outcome[mode] = (10 * np.log10(power / error), np.concatenate(soft))
    return outcome, bits[0]


@pytest.mark.parametrize("name,snr_db", [(n, s) for n in DFTS_JOBS for s in (0, 10, 20, 30)])
def test_dfts_fixed_against_float(name, snr_db):
    outcome, bits = _dfts_run(name, snr_db)
    float_sinr, float_soft = outcome["float"]
    fixed_sinr, fixed_soft = outcome["fixed"]
    assert abs(fixed_sinr - float_sinr) <= 0.5, (float_sinr, fixed_sinr)
    raw_ber = np.mean((float_soft < 0) != (bits == 1))
    if raw_ber < 0.01:
        agree = np.mean((fixed_soft < 0) == (float_soft < 0))
        assert agree >= 0.995, (raw_ber, agree)


def test_dfts_float_model_decodes_the_sent_bits():
    for name in DFTS_JOBS:
        outcome, bits = _dfts_run(name, 30)
        sinr_db, soft = outcome["float"]
        assert sinr_db > 20, (name, sinr_db)
        assert np.mean((soft < 0) != (bits == 1)) < 1e-3, name
