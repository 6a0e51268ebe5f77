#!/usr/bin/env python3
"""Stimulus and expected responses for the ckd_tint bench, from the numerics chapter."""

import argparse
import math
import random
import sys

MAX_LAYERS = 4
MAX_ANTENNAS = 4
MAX_PRBS = 273


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def sat(x, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, x))


ANGLES = [int(math.floor(65536 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5)) for i in range(14)]


def cordic_angle(x, y):
    """Vectoring CORDIC of the numerics chapter, angle as a signed 16-bit value."""
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 15
    for i in range(14):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
    z &= 0xFFFF
    return z - 0x10000 if z & 0x8000 else z


def cfo_of(c_re, c_im, kc):
    magnitude = abs(c_re) | abs(c_im)
    if magnitude == 0:
        return 0
    s = max(0, magnitude.bit_length() - 15)
    a = cordic_angle(c_re >> s, c_im >> s)
    return sat(rnd(a * kc, 16), 16)


def mask(value, bits):
    return value & ((1 << bits) - 1)


class Packer:
    """Packs struct fields from the most significant one down."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def put(self, value, bits):
        self.value = (self.value << bits) | mask(value, bits)
        self.width += bits


def pack_cplx(p, z):
    p.put(z[1], 16)
    p.put(z[0], 16)


def pack_h(p, h):
    for l in reversed(range(MAX_LAYERS)):
        for a in reversed(range(MAX_ANTENNAS)):
            pack_cplx(p, h[l][a])


def pack_chan(h, prb, position, last, last_of_est, slope):
    p = Packer()
    pack_h(p, h)
    p.put(prb, 9)
    p.put(position, 2)
    p.put(last, 1)
    p.put(last_of_est, 1)
    for l in reversed(range(MAX_LAYERS)):
        p.put(slope[l], 24)
    return p.value


def pack_request(segment, prb, first):
    p = Packer()
    p.put(segment, 2)
    p.put(prb, 9)
    p.put(first, 1)
    return p.value


def pack_response(h, cfo, slope, rsrp, cfo_sum, first):
    p = Packer()
    pack_h(p, h)
    for l in reversed(range(MAX_LAYERS)):
        p.put(cfo[l], 16)
    for l in reversed(range(MAX_LAYERS)):
        p.put(slope[l], 24)
    for l in reversed(range(MAX_LAYERS)):
        p.put(rsrp[l], 48)
    for l in reversed(range(MAX_LAYERS)):
        p.put(cfo_sum[l], 32)
    for l in reversed(range(MAX_LAYERS)):
        p.put(0, 40)
    p.put(first, 1)
    return p.value


def random_value(rng, style):
    if style == 0:
        return rng.randint(-32768, 32767)
    if style == 1:
        return rng.choice([-32768, 32767, -32767, 0])
    return rng.randint(-300, 300)


def make_job(rng, index):
    npos = rng.randint(1, 4)
    if index == 0:
        n = MAX_PRBS if rng.random() < 0.5 else rng.randint(40, 60)
    else:
        n = rng.choice([1, 2, 3, rng.randint(4, 24)])
    symbols = sorted(rng.sample(range(14), npos))
    double = npos <= 2 and rng.random() < 0.3 and max(symbols) < 13
    times = [2 * s + (1 if double else 0) for s in symbols]
    kc = 0 if npos == 1 else int(math.floor(65536 * (npos - 1) / (times[-1] - times[0]) + 0.5))
    layers = rng.randint(1, 15) if rng.random() < 0.3 else (1 << rng.randint(1, 4)) - 1
    antennas = rng.randint(1, 15) if rng.random() < 0.3 else (1 << rng.randint(1, 4)) - 1
    slope = [rng.randint(-(1 << 23), (1 << 23) - 1) for _ in range(MAX_LAYERS)]
    style = rng.choice([0, 0, 1, 2, 3])
    hp = {}
    for prb in range(n):
        base = [[(rng.randint(-20000, 20000), rng.randint(-20000, 20000))
                 for _ in range(MAX_ANTENNAS)] for _ in range(MAX_LAYERS)]
        rate = rng.uniform(-0.4, 0.4)
        zero = rng.random() < 0.05
        for p in range(npos):
            h = []
            for l in range(MAX_LAYERS):
                row = []
                for a in range(MAX_ANTENNAS):
                    if zero:
                        row.append((0, 0))
                    elif style == 3:
                        br, bi = base[l][a]
                        angle = rate * times[p]
                        re = br * math.cos(angle) - bi * math.sin(angle) + rng.randint(-200, 200)
                        im = br * math.sin(angle) + bi * math.cos(angle) + rng.randint(-200, 200)
                        row.append((sat(int(re), 16), sat(int(im), 16)))
                    else:
                        row.append((random_value(rng, style), random_value(rng, style)))
                h.append(row)
            hp[prb, p] = h
    return {"n": n, "npos": npos, "kc": kc, "layers": layers, "antennas": antennas,
            "slope": slope, "hp": hp, "abort": index > 0 and rng.random() < 0.15,
            "prb_start": rng.randint(0, MAX_PRBS - n)}


def expected(job):
    n, npos = job["n"], job["npos"]
    lane = [[bool(job["layers"] >> l & 1) and bool(job["antennas"] >> a & 1)
             for a in range(MAX_ANTENNAS)] for l in range(MAX_LAYERS)]
    w = [[0] * n for _ in range(MAX_LAYERS)]
    rsrp = [0] * MAX_LAYERS
    for l in range(MAX_LAYERS):
        if not job["layers"] >> l & 1:
            continue
        for prb in range(n):
            c_re = c_im = 0
            for p in range(npos):
                for a in range(MAX_ANTENNAS):
                    if not lane[l][a]:
                        continue
                    hr, hi = job["hp"][prb, p][l][a]
                    rsrp[l] += hr * hr + hi * hi
                    if p > 0:
                        gr, gi = job["hp"][prb, p - 1][l][a]
                        c_re += hr * gr + hi * gi
                        c_im += hi * gr - hr * gi
            w[l][prb] = cfo_of(c_re, c_im, job["kc"])
    cfo_sum = [sum(w[l]) for l in range(MAX_LAYERS)]
    slope = [job["slope"][l] if job["layers"] >> l & 1 else 0 for l in range(MAX_LAYERS)]
    return lane, w, rsrp, cfo_sum, slope


def generate(seed, count, stim_path, expect_path):
    rng = random.Random(seed)
    with open(stim_path, "w") as stim, open(expect_path, "w") as expect:
        for index in range(count):
            job = make_job(rng, index)
            n, npos = job["n"], job["npos"]
            stim.write("J %d %d %d %d %d %d %d %d %d\n" % (
                n, npos, job["layers"], job["antennas"], job["kc"], job["prb_start"],
                job["abort"], 0 if index == 0 else rng.randint(30, 100), rng.randint(20, 100)))
            order = [(prb, p) for p in range(npos) for prb in range(n)]
            if job["abort"]:
                order = order[:rng.randint(1, len(order))]
            for k, (prb, p) in enumerate(order):
                last_of_est = int(not job["abort"] and k == len(order) - 1)
                last = int(prb == n - 1)
                stim.write("C %x\n" % pack_chan(job["hp"][prb, p], prb, p, last, last_of_est,
                                                job["slope"]))
            if job["abort"]:
                continue
            lane, w, rsrp, cfo_sum, slope = expected(job)
            requests = [(s, prb) for s in range(npos) for prb in range(n)]
            if rng.random() < 0.5:
                # the weight unit's order, every PRB of every segment
                requests = requests[:400]
            else:
                requests = rng.sample(requests, min(200, len(requests)))
                requests += rng.sample(requests, min(3, len(requests)))
            for s, prb in requests:
                first = int(prb == 0)
                stim.write("R %x\n" % pack_request(s, prb, first))
                h = [[job["hp"][prb, s][l][a] if lane[l][a] else (0, 0)
                      for a in range(MAX_ANTENNAS)] for l in range(MAX_LAYERS)]
                cfo = [w[l][prb] for l in range(MAX_LAYERS)]
                expect.write("%x\n" % pack_response(h, cfo, slope, rsrp, cfo_sum, first))


def check(expect_path, got_path):
    with open(expect_path) as f:
        want = [line.strip() for line in f if line.strip()]
    try:
        with open(got_path) as f:
            got = [line.strip() for line in f if line.strip()]
    except OSError:
        print("FAIL: no output file %s" % got_path)
        return 1
    errors = 0
    for index, (w, g) in enumerate(zip(want, got)):
        if int(w, 16) != int(g, 16):
            errors += 1
            if errors <= 5:
                print("FAIL: response %d\n  want %s\n  got  %s" % (index, w, g))
    if len(want) != len(got):
        print("FAIL: %d responses expected, %d received" % (len(want), len(got)))
        errors += 1
    if errors:
        print("FAIL: %d mismatches" % errors)
        return 1
    print("PASS: %d responses match" % len(want))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=12)
    parser.add_argument("--stim")
    parser.add_argument("--expect")
    parser.add_argument("--got")
    args = parser.parse_args()
    if args.mode == "gen":
        generate(args.seed, args.jobs, args.stim, args.expect)
        return 0
    return check(args.expect, args.got)


if __name__ == "__main__":
    sys.exit(main())
