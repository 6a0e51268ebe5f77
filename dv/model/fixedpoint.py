"""Shared fixed-point operators, on Python ints or NumPy int64 arrays."""

import math

import numpy as np


def rnd(x, shift):
    if shift == 0:
        return x
    return (x + (1 << (shift - 1))) >> shift


def sat(x, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, low, high)
    return min(max(x, low), high)


def usat(x, bits):
    high = (1 << bits) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, 0, high)
    return min(max(x, 0), high)


def cmul(ar, ai, br, bi, out_bits, shift, conj=False):
    """ckd_cmul: exact products, then round and saturate each part."""
    if conj:
        re = ar * br + ai * bi
        im = ai * br - ar * bi
    else:
        re = ar * br - ai * bi
        im = ai * br + ar * bi
    return sat(rnd(re, shift), out_bits), sat(rnd(im, shift), out_bits)


def _round_away(v):
    return int(math.floor(abs(v) + 0.5)) * (1 if v >= 0 else -1)


SINE_TABLE = [_round_away(32767 * math.sin(math.pi * k / 512)) for k in range(257)]


def _quarter(i):
    q = i >> 8
    j = i & 255
    if q == 0:
        return SINE_TABLE[j]
    if q == 1:
        return SINE_TABLE[256 - j]
    if q == 2:
        return -SINE_TABLE[j]
    return -SINE_TABLE[256 - j]


def sincos(phase):
    """ckd_sincos: 16-bit phase, full turn 2^16; returns (sin, cos) in Q1.15."""
    p = int(phase) & 0xFFFF
    i = ((p + 32) >> 6) & 1023
    return _quarter(i), _quarter((i + 256) & 1023)


CORDIC_STAGES = 14
CORDIC_ANGLES = [_round_away(2 ** 16 * math.atan(2.0 ** -i) / (2 * math.pi))
                 for i in range(CORDIC_STAGES)]
CORDIC_GAIN = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(CORDIC_STAGES))


def signed16(z):
    z &= 0xFFFF
    return z - 0x10000 if z & 0x8000 else z


def cordic_vector(x, y):
    """ckd_cordic vectoring: returns (angle as signed 16 bits, magnitude with gain K)."""
    x = int(x)
    y = int(y)
    if x < 0:
        x, y, z = -x, -y, 1 << 15
    else:
        z = 0
    for i in range(CORDIC_STAGES):
        x_old = x
        if y >= 0:
            x = x + (y >> i)
            y = y - (x_old >> i)
            z = z + CORDIC_ANGLES[i]
        else:
            x = x - (y >> i)
            y = y + (x_old >> i)
            z = z - CORDIC_ANGLES[i]
        z &= 0xFFFF
    return signed16(z), x


def cordic_rotate(x, y, z):
    """ckd_cordic rotation by z (full turn 2^16); outputs carry the gain K."""
    x = int(x)
    y = int(y)
    zs = signed16(int(z))
    if zs > (1 << 14) or zs < -(1 << 14):
        x, y = -x, -y
        zs = signed16(zs - (1 << 15))
    for i in range(CORDIC_STAGES):
        x_old, y_old = x, y
        if zs >= 0:
            x = x_old - (y_old >> i)
            y = y_old + (x_old >> i)
            zs = signed16(zs - CORDIC_ANGLES[i])
        else:
            x = x_old + (y_old >> i)
            y = y_old - (x_old >> i)
            zs = signed16(zs + CORDIC_ANGLES[i])
    return x, y


RECIP_SEED = [_round_away(2 ** 16 / (1 + (s + 0.5) / 64)) for s in range(64)]


def recip(x):
    """ckd_recip: x normalised with bit 15 set; returns 1/X in UQ1.16, exact at x = 2^15."""
    x = int(x)
    assert 0x8000 <= x <= 0xFFFF
    if x == 0x8000:
        return 1 << 16
    r0 = RECIP_SEED[(x >> 9) & 63]
    p = x * r0
    d = ((1 << 32) - p + (1 << 15)) >> 16
    return usat((r0 * d + (1 << 14)) >> 15, 16)


_SINE = np.array(SINE_TABLE, dtype=np.int64)
_ANGLES = np.array(CORDIC_ANGLES, dtype=np.int64)
_SEEDS = np.array(RECIP_SEED, dtype=np.int64)


def _quarter_array(i):
    q = i >> 8
    j = i & 255
    value = np.where(q & 1, _SINE[256 - j], _SINE[j])
    return np.where(q >= 2, -value, value)


def sincos_array(phase):
    p = np.asarray(phase, dtype=np.int64) & 0xFFFF
    i = ((p + 32) >> 6) & 1023
    return _quarter_array(i), _quarter_array((i + 256) & 1023)


def signed16_array(z):
    z = np.asarray(z, dtype=np.int64) & 0xFFFF
    return np.where(z & 0x8000, z - 0x10000, z)


def cordic_vector_array(x, y):
    x = np.asarray(x, dtype=np.int64).copy()
    y = np.asarray(y, dtype=np.int64).copy()
    negative = x < 0
    x = np.where(negative, -x, x)
    y = np.where(negative, -y, y)
    z = np.where(negative, 1 << 15, 0).astype(np.int64)
    for i in range(CORDIC_STAGES):
        up = y >= 0
        x_old = x
        x = np.where(up, x + (y >> i), x - (y >> i))
        y = np.where(up, y - (x_old >> i), y + (x_old >> i))
        z = (np.where(up, z + _ANGLES[i], z - _ANGLES[i])) & 0xFFFF
    return signed16_array(z), x


def cordic_rotate_array(x, y, z):
    x = np.asarray(x, dtype=np.int64).copy()
    y = np.asarray(y, dtype=np.int64).copy()
    zs = signed16_array(z)
    flip = (zs > (1 << 14)) | (zs < -(1 << 14))
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    zs = np.where(flip, signed16_array(zs - (1 << 15)), zs)
    for i in range(CORDIC_STAGES):
        up = zs >= 0
        x_old, y_old = x, y
        x = np.where(up, x_old - (y_old >> i), x_old + (y_old >> i))
        y = np.where(up, y_old + (x_old >> i), y_old - (x_old >> i))
        zs = signed16_array(np.where(up, zs - _ANGLES[i], zs + _ANGLES[i]))
    return x, y


def recip_array(x):
    x = np.asarray(x, dtype=np.int64)
    r0 = _SEEDS[(x >> 9) & 63]
    p = x * r0
    d = ((1 << 32) - p + (1 << 15)) >> 16
    y = np.clip((r0 * d + (1 << 14)) >> 15, 0, 0xFFFF)
    return np.where(x == 0x8000, 1 << 16, y)


def leading_zeros(x, bits):
    """Leading zeros of a non-negative value in a field of the given width."""
    x = np.asarray(x, dtype=np.int64)
    count = np.full(x.shape, bits, dtype=np.int64)
    for b in range(bits):
        count = np.where((x >> b) > 0, bits - 1 - b, count)
    return count
