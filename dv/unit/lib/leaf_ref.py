#!/usr/bin/env python3
"""Write the leaf bench vectors from an integer model of the shared operators."""

import argparse
import math
import random
from pathlib import Path

SEED = 20261220


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def usat(value, bits):
    return max(0, min((1 << bits) - 1, value))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unsigned(value, bits):
    return value & ((1 << bits) - 1)


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


# complex multiply
def cmul(a, b, conj, a_width, b_width, out_width, shift):
    ar, ai = signed(a, a_width), signed(a >> a_width, a_width)
    br, bi = signed(b, b_width), signed(b >> b_width, b_width)
    if conj:
        re = ar * br + ai * bi
        im = ai * br - ar * bi
    else:
        re = ar * br - ai * bi
        im = ai * br + ar * bi
    out_re = unsigned(sat(rnd(re, shift), out_width), out_width)
    out_im = unsigned(sat(rnd(im, shift), out_width), out_width)
    return (out_im << out_width) | out_re


# sine and cosine
SINE_TABLE = [round_half_away(32767 * math.sin(math.pi * k / 512)) for k in range(257)]


def quarter_wave(index):
    quadrant, j = index >> 8, index % 256
    magnitude = SINE_TABLE[j] if quadrant in (0, 2) else SINE_TABLE[256 - j]
    return -magnitude if quadrant >= 2 else magnitude


def sincos(phase):
    index = ((phase + 32) >> 6) % 1024
    return quarter_wave((index + 256) % 1024), quarter_wave(index)


# cordic
ITERATIONS = 14
ANGLES = [round_half_away(65536 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(ITERATIONS)]


def cordic_vector(x, y):
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 15
    for i in range(ITERATIONS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
        z %= 1 << 16
    return x, y, z


def cordic_rotate(x, y, z):
    if signed(z, 16) > (1 << 14) or signed(z, 16) < -(1 << 14):
        x, y, z = -x, -y, (z - (1 << 15)) % (1 << 16)
    for i in range(ITERATIONS):
        if signed(z, 16) >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        z %= 1 << 16
    return x, y, z


# reciprocal
SEEDS = [round(65536 / (1 + (s + 0.5) / 64)) for s in range(64)]
RECIP_BOUND = 4.5


def recip(x):
    assert x >> 15 == 1
    if x == 1 << 15:
        return 1 << 16
    r0 = SEEDS[(x >> 9) & 63]
    p = x * r0
    d = ((1 << 32) - p + (1 << 15)) >> 16
    return usat((r0 * d + (1 << 14)) >> 15, 16)


def hex_digits(bits):
    return (bits + 3) // 4


# one hexadecimal record per line, inputs first
def write_vectors(path, rows, widths):
    with open(path, "w", encoding="ascii") as out:
        for row in rows:
            fields = [f"{unsigned(v, w):0{hex_digits(w)}x}" for v, w in zip(row, widths)]
            out.write(" ".join(fields) + "\n")


def edge_values(bits):
    top = (1 << (bits - 1)) - 1
    return [-(1 << (bits - 1)), -top, -1, 0, 1, top]


def cmul_rows(rng, a_width, b_width, out_width, shift, count):
    rows = []
    edges_a = edge_values(a_width)
    edges_b = edge_values(b_width)
    for ar in edges_a:
        for ai in edges_a:
            for br in edges_b:
                for bi in (edges_b[0], edges_b[-1], 0):
                    rows.append((ar, ai, br, bi, rng.getrandbits(1)))
    for _ in range(count):
        rows.append((signed(rng.getrandbits(a_width), a_width), signed(rng.getrandbits(a_width), a_width),
                     signed(rng.getrandbits(b_width), b_width), signed(rng.getrandbits(b_width), b_width),
                     rng.getrandbits(1)))
    result = []
    for ar, ai, br, bi, conj in rows:
        a = (unsigned(ai, a_width) << a_width) | unsigned(ar, a_width)
        b = (unsigned(bi, b_width) << b_width) | unsigned(br, b_width)
        result.append((conj, a, b, cmul(a, b, conj, a_width, b_width, out_width, shift)))
    return result


def cordic_rows(rng, width, rotate, count):
    inputs = []
    edges = edge_values(width)
    for x in edges:
        for y in edges:
            inputs.append((x, y, rng.getrandbits(16)))
    for z in (0, 1 << 14, (1 << 14) + 1, 0xC000, 0xBFFF, 0x8000, 0x7FFF, 0xFFFF):
        inputs.append((edges[-1], edges[0], z))
    for _ in range(count):
        inputs.append((signed(rng.getrandbits(width), width), signed(rng.getrandbits(width), width),
                       rng.getrandbits(16)))
    rows = []
    for x, y, z in inputs:
        if rotate:
            xo, yo, zo = cordic_rotate(x, y, z)
        else:
            xo, yo, zo = cordic_vector(x, y)
        assert -(1 << (width + 1)) <= xo < (1 << (width + 1)), "magnitude exceeds the working width"
        assert -(1 << (width + 1)) <= yo < (1 << (width + 1)), "magnitude exceeds the working width"
        rows.append((x, y, z, xo, yo, zo))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=Path)
    args = parser.parse_args()
    args.outdir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)

    # configurations match the bench parameters
    for name, a_width, b_width, out_width, shift in (("cmul_a", 16, 16, 16, 15),
                                                     ("cmul_b", 12, 18, 20, 10),
                                                     ("cmul_c", 16, 16, 24, 0)):
        rows = cmul_rows(rng, a_width, b_width, out_width, shift, 4000)
        write_vectors(args.outdir / f"{name}.hex", rows, (1, 2 * a_width, 2 * b_width, 2 * out_width))

    rows = [(p, *sincos(p)) for p in range(1 << 16)]
    write_vectors(args.outdir / "sincos.hex", rows, (16, 16, 16))

    for name, width, rotate in (("cordic_vector16", 16, False), ("cordic_rotate16", 16, True),
                                ("cordic_vector20", 20, False)):
        rows = cordic_rows(rng, width, rotate, 4000)
        write_vectors(args.outdir / f"{name}.hex", rows, (width, width, 16, width + 2, width + 2, 16))

    rows = [(x, recip(x)) for x in range(1 << 15, 1 << 16)]
    # the expected values against 2^31 / x before they are written
    worst = max(abs(y - (1 << 31) / x) for x, y in rows)
    if recip(1 << 15) != 1 << 16 or worst > RECIP_BOUND:
        raise SystemExit(f"recip: {worst:.3f} LSB from 2^31 / x, limit {RECIP_BOUND}")
    write_vectors(args.outdir / "recip.hex", rows, (16, 17))


if __name__ == "__main__":
    main()
