import functools
import itertools
import math

import numpy as np
import pytest

import channel
import receiver_fixed as rf

# numerics chapter, LLR: Nm per Qm, Kn = round(2^16/Nm), Kq = round(2^13 sqrt(Nm))
NM = {1: 2, 2: 2, 4: 10, 6: 42, 8: 170}


def kn(qm):
    return math.floor(2 ** 16 / NM[qm] + 0.5)


def kq(qm):
    return math.floor(2 ** 13 * math.sqrt(NM[qm]) + 0.5)


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def gain(sinr, qm):
    g = int(sinr) * kn(qm)
    if g == 0:
        return 0, 0
    eg = g.bit_length() - 12
    m = rnd(g, eg) if eg >= 0 else g << -eg
    return min(max(m, 0), 4095), eg


def scale(mt, mg, eg):
    return min(max(rnd(mg * mt, 32 - eg), -127), 127)


def to_level_units(x, qm):
    return min(max(rnd(int(x) * kq(qm), 15), -32768), 32767)


@functools.lru_cache(maxsize=None)
def dimension_levels(qm):
    """Level and bits c_0 .. c_(q-1) of one dimension, read off the transmit mapping."""
    q = qm // 2
    table = []
    for code in itertools.product((0, 1), repeat=q):
        bits = np.zeros(qm, dtype=np.uint8)
        bits[0::2] = code
        point = channel.modulate(bits, qm)[0] * math.sqrt(NM[qm])
        table.append((int(round(point.real)), code))
    return table


def metrics(u, qm):
    out = []
    table = dimension_levels(qm)
    for j in range(qm // 2):
        s0 = min((v for v, c in table if c[j] == 0), key=lambda v: abs(u - 1024 * v))
        s1 = min((v for v, c in table if c[j] == 1), key=lambda v: abs(u - 1024 * v))
        out.append((s0 - s1) * (2 * u - 1024 * (s0 + s1)))
    return out


def reference_llrs(xr, xi, sinr, qm):
    mg, eg = gain(sinr, qm)
    if qm == 1:
        return [scale(4 * (to_level_units(xr, qm) + to_level_units(xi, qm)), mg, eg)]
    mi = metrics(to_level_units(xr, qm), qm)
    mq = metrics(to_level_units(xi, qm), qm)
    out = []
    for j in range(qm // 2):
        out += [scale(mi[j], mg, eg), scale(mq[j], mg, eg)]
    return out


def rounding_to_4096(qm, count=3):
    """SINR values whose gain mantissa rounds up to 4096 and must clamp."""
    found = []
    for sinr in range(1, 1 << 24):
        g = sinr * kn(qm)
        eg = g.bit_length() - 12
        if eg > 0 and rnd(g, eg) == 4096:
            found.append(sinr)
            if len(found) == count:
                break
    return found


def sinr_edges(qm, rng):
    values = [0, 1, 2, 3, 7, 255, 256, 257, 4095, 4096, 1 << 16, (1 << 23) + 1, (1 << 24) - 1]
    values += rounding_to_4096(qm)
    values += [int(v) for v in np.exp(rng.uniform(0, math.log(1 << 24), 12))]
    return values


def level_edges(qm, rng):
    """Equalized components on and around the decision boundaries, at zero and at full scale."""
    top = 1 << (qm // 2) if qm > 1 else 2
    values = [0, 1, -1, 32767, -32768, 32766, -32767]
    for boundary in range(-top, top + 1, 2):
        centre = boundary * 4096 / math.sqrt(NM[qm])
        values += [int(math.floor(centre)) + d for d in (-2, -1, 0, 1, 2)]
    values += [int(v) for v in rng.integers(-32768, 32768, 16)]
    return values


@pytest.mark.parametrize("qm", [1, 2, 4, 6, 8])
def test_constants(qm):
    assert rf.KN[rf.NM[qm]] == kn(qm)
    assert rf.KQ[rf.NM[qm]] == kq(qm)


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_gain_mantissa_and_exponent(qm):
    rng = np.random.default_rng(qm)
    sinr = np.array(sinr_edges(qm, rng) + [int(v) for v in rng.integers(0, 1 << 24, 500)])
    mg, eg = rf.llr_gain(sinr, rf.NM[qm])
    for s, m, e in zip(sinr, mg, eg):
        assert (int(m), int(e)) == gain(s, qm), s
        if s:
            g = int(s) * kn(qm)
            assert 2048 <= m <= 4095 and -11 <= e <= 27
            assert abs(int(m) * 2.0 ** int(e) - g) < g * 2.0 ** -12


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_llrs_against_reference(qm):
    rng = np.random.default_rng(10 + qm)
    sinrs = sinr_edges(qm, rng)
    xs = level_edges(qm, rng)
    pairs = [(s, x, xs[int(rng.integers(len(xs)))]) for s in sinrs for x in xs]
    sinr = np.array([p[0] for p in pairs], dtype=np.int64)
    xr = np.array([p[1] for p in pairs], dtype=np.int64)
    xi = np.array([p[2] for p in pairs], dtype=np.int64)
    got = rf.llr_layer(xr, xi, sinr, qm)
    for index, (s, a, b) in enumerate(pairs):
        assert list(got[index]) == reference_llrs(a, b, s, qm), (s, a, b)


def test_clamp_and_rounding_at_half():
    # QPSK, sinr 1: g = 2^15, mg = 2048 and eg = 4, so with mt = 4U the LLR is rnd(U, 15)
    assert gain(1, 2) == (2048, 4)
    half = 1 << 14
    sinr = np.array([1] * 4 + [(1 << 24) - 1] * 2, dtype=np.int64)
    xr = np.zeros(6, dtype=np.int64)
    got = rf.llr_layer(xr, xr, sinr, 2)
    assert not got.any()
    for u, expected in ((half, 1), (-half, 0), (half - 1, 0), (-half - 1, -1)):
        mg, eg = rf.llr_gain(np.array([1]), 2)
        assert int(rf.llr_scale(mg, eg, np.array([4 * u]))[0]) == expected
    xr = np.array([32767, -32768], dtype=np.int64)
    got = rf.llr_layer(xr, xr, np.array([(1 << 24) - 1] * 2, dtype=np.int64), 2)
    assert got.tolist() == [[127, 127], [-127, -127]]


def test_pi2_bpsk_against_reference_and_transmit_mapping():
    rng = np.random.default_rng(3)
    xs = level_edges(1, rng)
    count = 400
    edges = sinr_edges(2, rng)
    sinr = np.array([edges[i % len(edges)] for i in range(count)], dtype=np.int64)
    xr = np.array([xs[int(rng.integers(len(xs)))] for _ in range(count)], dtype=np.int64)
    xi = np.array([xs[int(rng.integers(len(xs)))] for _ in range(count)], dtype=np.int64)
    got = rf.llr_layer(xr, xi, sinr, 1)
    for i in range(count):
        a, b = (int(xi[i]), -int(xr[i])) if i % 2 else (int(xr[i]), int(xi[i]))
        assert got[i, 0] == reference_llrs(a, b, int(sinr[i]), 1)[0], i

    # noiseless symbols give the sign of the sent bit at even and odd indices
    bits = rng.integers(0, 2, 64, dtype=np.uint8)
    points = channel.modulate(bits, 1)
    xr = np.round(points.real * 4096).astype(np.int64)
    xi = np.round(points.imag * 4096).astype(np.int64)
    got = rf.llr_layer(xr, xi, np.full(64, 256, dtype=np.int64), 1)[:, 0]
    assert np.all(np.sign(got) == 1 - 2 * bits.astype(np.int64))
