"""ckd_tdec in the fixed-point formats of the numerics chapter (transform decoder)."""

import math

import numpy as np

import fixedpoint as fx

SAMPLE_BITS = 18
TABLE_SIZE = 1024
K3 = 56756
C1 = 20252
C2 = -53020
S1 = 62328
S2 = 38521


def _round_half_up(v):
    return int(math.floor(v + 0.5))


TWIDDLE_TABLE = np.array([_round_half_up(2 ** 16 * math.sin(math.pi * k / 2048))
                          for k in range(TABLE_SIZE + 1)], dtype=np.int64)


def factor(prbs):
    """Exponents (a, b, c) of prbs = 2^a 3^b 5^c, or None when prbs has another factor."""
    exponents = []
    rest = prbs
    for prime in (2, 3, 5):
        count = 0
        while rest > 1 and rest % prime == 0:
            rest //= prime
            count += 1
        exponents.append(count)
    if prbs < 1 or rest != 1:
        return None
    return tuple(exponents)


def stage_plan(prbs):
    a, b, c = factor(prbs)
    return [4] + [4] * (a // 2) + [2] * (a % 2) + [3] * b + [5] * c + [3]


def twiddle_step(size):
    return _round_half_up(2 ** 32 / size)


def output_gain(prbs):
    size = 12 * prbs
    return _round_half_up(2 ** 15 * 2 ** len(stage_plan(prbs)) / math.sqrt(size))


def twiddle(theta):
    """(cos, sin) in Q1.16 of a phase with a full turn of 2^32."""
    theta = np.asarray(theta, dtype=np.int64)
    i = ((theta + (1 << 19)) >> 20) & 4095

    def sine(index):
        q = index >> 10
        k = index & 1023
        value = np.where(q & 1, TWIDDLE_TABLE[1024 - k], TWIDDLE_TABLE[k])
        return np.where(q >= 2, -value, value)

    return sine((i + 1024) & 4095), sine(i)


def _half(re, im):
    return fx.sat(fx.rnd(re, 1), SAMPLE_BITS), fx.sat(fx.rnd(im, 1), SAMPLE_BITS)


def _wide(re, im):
    return fx.sat(fx.rnd(re, 17), SAMPLE_BITS), fx.sat(fx.rnd(im, 17), SAMPLE_BITS)


def butterfly(radix, xr, xi):
    """Outputs y_m (lists of arrays) of one radix from the inputs x_r."""
    if radix == 2:
        return [_half(xr[0] + xr[1], xi[0] + xi[1]), _half(xr[0] - xr[1], xi[0] - xi[1])]

    if radix == 4:
        ar, ai = xr[0] + xr[2], xi[0] + xi[2]
        br, bi = xr[0] - xr[2], xi[0] - xi[2]
        cr, ci = xr[1] + xr[3], xi[1] + xi[3]
        er, ei = xr[1] - xr[3], xi[1] - xi[3]
        return [_half(ar + cr, ai + ci), _half(br - ei, bi + er),
                _half(ar - cr, ai - ci), _half(br + ei, bi - er)]

    if radix == 3:
        sr, si = xr[1] + xr[2], xi[1] + xi[2]
        er, ei = xr[1] - xr[2], xi[1] - xi[2]
        tr = (1 << 16) * xr[0] - (1 << 15) * sr
        ti = (1 << 16) * xi[0] - (1 << 15) * si
        zr, zi = K3 * er, K3 * ei
        return [_half(xr[0] + sr, xi[0] + si), _wide(tr - zi, ti + zr), _wide(tr + zi, ti - zr)]

    if radix == 5:
        a1r, a1i = xr[1] + xr[4], xi[1] + xi[4]
        a2r, a2i = xr[2] + xr[3], xi[2] + xi[3]
        b1r, b1i = xr[1] - xr[4], xi[1] - xi[4]
        b2r, b2i = xr[2] - xr[3], xi[2] - xi[3]
        r1r = (1 << 16) * xr[0] + C1 * a1r + C2 * a2r
        r1i = (1 << 16) * xi[0] + C1 * a1i + C2 * a2i
        r2r = (1 << 16) * xr[0] + C2 * a1r + C1 * a2r
        r2i = (1 << 16) * xi[0] + C2 * a1i + C1 * a2i
        i1r, i1i = S1 * b1r + S2 * b2r, S1 * b1i + S2 * b2i
        i2r, i2i = S2 * b1r - S1 * b2r, S2 * b1i - S1 * b2i
        return [_half(xr[0] + a1r + a2r, xi[0] + a1i + a2i),
                _wide(r1r - i1i, r1i + i1r),
                _wide(r2r - i2i, r2i + i2r),
                _wide(r2r + i2i, r2i - i2r),
                _wide(r1r + i1i, r1i - i1r)]

    raise ValueError(radix)


def output_order(plan):
    """Output sample n held in d(t), for every t."""
    size = math.prod(plan)
    t = np.arange(size, dtype=np.int64)
    n = np.zeros(size, dtype=np.int64)
    stride = 1
    length = size
    for radix in plan:
        length //= radix
        digit = (t // length) % radix
        n += digit * stride
        stride *= radix
    return n


def idft(xr, xi):
    """Unitary IDFT of one symbol of 12 N samples in Q3.12, as ckd_tdec computes it."""
    size = len(xr)
    prbs = size // 12
    if size != 12 * prbs or factor(prbs) is None:
        raise ValueError(f"no transform of {size} points")
    plan = stage_plan(prbs)
    step = twiddle_step(size)
    dr = 2 * np.asarray(xr, dtype=np.int64)
    di = 2 * np.asarray(xi, dtype=np.int64)

    stride = 1
    for radix in plan:
        length = size // (stride * radix)
        blocks_r = dr.reshape(-1, radix, length)
        blocks_i = di.reshape(-1, radix, length)
        outputs = butterfly(radix, [blocks_r[:, r, :] for r in range(radix)],
                            [blocks_i[:, r, :] for r in range(radix)])
        v = (stride * step) & 0xFFFFFFFF
        j = np.arange(length, dtype=np.int64)
        new_r = np.empty_like(blocks_r)
        new_i = np.empty_like(blocks_i)
        for m, (yr, yi) in enumerate(outputs):
            c, s = twiddle((m * j * v) & 0xFFFFFFFF)
            new_r[:, m, :] = fx.sat(fx.rnd(yr * c - yi * s, 16), SAMPLE_BITS)
            new_i[:, m, :] = fx.sat(fx.rnd(yi * c + yr * s, 16), SAMPLE_BITS)
        dr = new_r.reshape(size)
        di = new_i.reshape(size)
        stride *= radix

    gain = output_gain(prbs)
    n = output_order(plan)
    out_r = np.zeros(size, dtype=np.int64)
    out_i = np.zeros(size, dtype=np.int64)
    out_r[n] = fx.sat(fx.rnd(dr * gain, 16), 16)
    out_i[n] = fx.sat(fx.rnd(di * gain, 16), 16)
    return out_r, out_i
