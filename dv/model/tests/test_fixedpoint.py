import math

import numpy as np

import fixedpoint as fx
import receiver_fixed as rf


def test_rnd_and_sat():
    assert fx.rnd(5, 1) == 3
    assert fx.rnd(-5, 1) == -2
    assert fx.rnd(-6, 2) == -1
    assert fx.rnd(7, 0) == 7
    assert fx.sat(40000, 16) == 32767
    assert fx.sat(-40000, 16) == -32768
    assert fx.usat(-3, 8) == 0
    assert fx.usat(300, 8) == 255


def test_cmul():
    assert fx.cmul(3, 4, 5, -2, 16, 0) == (23, 14)
    assert fx.cmul(3, 4, 5, -2, 16, 0, conj=True) == (7, 26)
    assert fx.cmul(32767, 32767, 32767, 32767, 16, 15) == (0, 32767)


def test_sine_table():
    assert fx.SINE_TABLE[0] == 0
    assert fx.SINE_TABLE[256] == 32767
    assert fx.SINE_TABLE[128] == 23170
    assert fx.sincos(0) == (0, 32767)
    assert fx.sincos(1 << 14) == (32767, 0)
    assert fx.sincos(1 << 15) == (0, -32767)
    assert fx.sincos(3 << 14) == (-32767, 0)
    # 31 rounds down to index 0, 32 rounds up to index 1
    assert fx.sincos(31)[0] == 0
    assert fx.sincos(32)[0] == fx.SINE_TABLE[1]
    for phase in range(0, 65536, 97):
        s, c = fx.sincos(phase)
        assert abs(s - 32767 * math.sin(2 * math.pi * phase / 65536)) < 110
        assert abs(c - 32767 * math.cos(2 * math.pi * phase / 65536)) < 110


def test_cordic_angles():
    assert fx.CORDIC_ANGLES[0] == 8192
    assert abs(fx.CORDIC_GAIN - 1.64676) < 1e-5
    for angle in np.linspace(-math.pi + 0.01, math.pi - 0.01, 41):
        x = int(round(20000 * math.cos(angle)))
        y = int(round(20000 * math.sin(angle)))
        z, magnitude = fx.cordic_vector(x, y)
        assert abs(z / 65536 * 2 * math.pi - angle) < 2e-3
        assert abs(magnitude - 20000 * fx.CORDIC_GAIN) < 8


def test_cordic_rotation():
    for angle in np.linspace(-math.pi, math.pi - 0.01, 37):
        z = int(round(angle / (2 * math.pi) * 65536)) & 0xFFFF
        x, y = fx.cordic_rotate(10000, 0, z)
        assert abs(x - 10000 * fx.CORDIC_GAIN * math.cos(angle)) < 8
        assert abs(y - 10000 * fx.CORDIC_GAIN * math.sin(angle)) < 8


def test_recip():
    for x in range(0x8000, 0x10000, 37):
        y = fx.recip(x)
        # one newton step from a 6-bit seed leaves at most (1/128)^2 relative error
        assert abs(y - min(2 ** 31 / x, 65535)) <= 2 ** 16 / 128 ** 2 + 1


def test_recip_exact_at_powers_of_two():
    for k in range(24):
        m, b = rf.norm16(1 << k)
        assert fx.recip(m) * 2 ** (-15 - b) == 2.0 ** -k


def test_recip_error_bound():
    x = np.arange(0x8000, 0x10000)
    error = fx.recip_array(x) - 2.0 ** 31 / x
    # worst over every input, in LSB of 2^-16: -4.46 at 0x83ea, +1.35 at 0x88ec
    assert error.max() < 1.5
    assert error.min() > -4.5
    assert np.all(np.abs(error) / (2.0 ** 31 / x) < 7.1e-5)


def test_array_forms_match():
    rng = np.random.default_rng(3)
    phases = rng.integers(0, 65536, 500)
    s, c = fx.sincos_array(phases)
    assert [(int(a), int(b)) for a, b in zip(s, c)] == [fx.sincos(p) for p in phases]
    x = rng.integers(-30000, 30000, 500)
    y = rng.integers(-30000, 30000, 500)
    z, m = fx.cordic_vector_array(x, y)
    assert [(int(a), int(b)) for a, b in zip(z, m)] == [fx.cordic_vector(a, b)
                                                      for a, b in zip(x, y)]
    rx, ry = fx.cordic_rotate_array(x, y, phases)
    assert [(int(a), int(b)) for a, b in zip(rx, ry)] == [fx.cordic_rotate(a, b, p)
                                                        for a, b, p in zip(x, y, phases)]
    values = rng.integers(0x8000, 0x10000, 500)
    assert [int(v) for v in fx.recip_array(values)] == [fx.recip(v) for v in values]
    assert list(fx.leading_zeros(np.array([0, 1, 2, 0x7FFF, 0x8000]), 16)) == [16, 15, 14, 1, 0]
