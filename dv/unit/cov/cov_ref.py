#!/usr/bin/env python3
"""Stimulus and expected responses for the ckd_cov bench, from the numerics chapter."""

import argparse
import math
import random
import sys

MAX_LAYERS = 4
MAX_ANTENNAS = 4
MAX_PRBS = 273
CHUNK_PRBS = 2
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def sat(x, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, x))


def cmul(a, b, width, shift, conj=False):
    ar, ai = a
    br, bi = b
    if conj:
        re, im = ar * br + ai * bi, ai * br - ar * bi
    else:
        re, im = ar * br - ai * bi, ai * br + ar * bi
    return sat(rnd(re, shift), width), sat(rnd(im, shift), width)


SEEDS = [int(math.floor(65536 / (1 + (s + 0.5) / 64) + 0.5)) for s in range(64)]


def recip(x):
    if x == 1 << 15:
        return 1 << 16
    r0 = SEEDS[(x >> 9) & 63]
    p = x * r0
    d = ((1 << 32) - p + (1 << 15)) >> 16
    return min((r0 * d + (1 << 14)) >> 15, 65535)


def norm16(v):
    b = v.bit_length()
    return (v >> (b - 16) if b > 16 else v << (16 - b)), b


def cdm_group(type2, k):
    return (k % 6) // 2 if type2 else k % 2


def mask(value, bits):
    return value & ((1 << bits) - 1)


class Packer:
    def __init__(self):
        self.value = 0

    def put(self, value, bits):
        self.value = (self.value << bits) | mask(value, bits)


def pack_cplx(p, z):
    p.put(z[1], 16)
    p.put(z[0], 16)


def pack_entry(y, pilots, seq, sc, symbol, second, position, last, last_of_pass, fr):
    p = Packer()
    for a in reversed(range(MAX_ANTENNAS)):
        pack_cplx(p, y[a])
    for l in reversed(range(MAX_LAYERS)):
        present, neg_i, neg_q = pilots[l]
        p.put(present, 1)
        p.put(neg_i, 1)
        p.put(neg_q, 1)
    pack_cplx(p, seq)
    p.put(sc, 12)
    p.put(symbol, 4)
    p.put(second, 1)
    p.put(position, 2)
    p.put(last, 1)
    p.put(last_of_pass, 1)
    for l in reversed(range(MAX_LAYERS)):
        for a in reversed(range(MAX_ANTENNAS)):
            pack_cplx(p, fr[l][a])
    return p.value


def pack_response(diag, offdiag):
    p = Packer()
    for a in reversed(range(MAX_ANTENNAS)):
        p.put(diag[a], 32)
    for i in reversed(range(len(PAIRS))):
        p.put(offdiag[i][1], 32)
        p.put(offdiag[i][0], 32)
    return p.value


def sample(rng, style):
    if style == 0:
        return rng.randint(-32768, 32767)
    if style == 1:
        return rng.choice([-32768, 32767, 0, -1])
    if style == 2:
        return 0
    return rng.randint(-2000, 2000)


def make_job(rng, index, build_prbs):
    dfts = rng.random() < 0.15
    type2 = (not dfts) and rng.random() < 0.5
    groups = 3 if type2 else 2
    cdm = 2 if dfts else rng.randint(1, groups)
    double = rng.random() < 0.4
    npos = rng.randint(1, 2 if double else 4)
    if index == 0:
        n = MAX_PRBS if rng.random() < 0.3 else rng.randint(30, 60)
    else:
        n = rng.choice([1, 2, 3, rng.randint(4, 40)])
    n = min(n, build_prbs)
    antennas = rng.randint(1, 15) if rng.random() < 0.4 else (1 << rng.randint(1, 4)) - 1
    if dfts:
        layers = 1
    else:
        layers = rng.randint(1, 15) if rng.random() < 0.4 else (1 << rng.randint(1, 4)) - 1
    layer_group = [rng.randrange(cdm) for _ in range(MAX_LAYERS)]
    if dfts:
        layer_group[0] = 0
    return {
        "prb_start": rng.randint(0, MAX_PRBS - n), "n": n, "type2": type2, "cdm": cdm,
        "double": double, "npos": npos, "log2": rng.randint(0, 4),
        "diag_load": rng.choice([0, rng.randint(0, 5000), rng.randint(0, (1 << 32) - 1)]),
        "layers": layers, "antennas": antennas, "dfts": dfts, "layer_group": layer_group,
        "style": rng.choice([0, 0, 1, 2, 3]), "interleave": rng.random() < 0.5,
        "abort": index > 0 and rng.random() < 0.15,
    }


def entries(rng, job):
    """Residual REs in stream order with their values."""
    n = job["n"]
    res_k = [k for k in range(12 * n) if cdm_group(job["type2"], k) < job["cdm"]]
    width = 2 if job["double"] else 1
    out = []
    for position in range(job["npos"]):
        symbol = 2 + 3 * position
        if width == 2 and job["interleave"]:
            order = []
            for chunk in range(0, n, CHUNK_PRBS):
                for second in range(2):
                    order += [(second, k) for k in res_k if chunk <= k // 12 < chunk + CHUNK_PRBS]
        else:
            order = [(second, k) for second in range(width) for k in res_k]
        last_index = {}
        for index, (second, k) in enumerate(order):
            last_index[second] = index
        for index, (second, k) in enumerate(order):
            last = int(last_index[second] == index)
            out.append((position, symbol + second, second, k, last,
                        int(last and position == job["npos"] - 1)))
    style = job["style"]
    stream = []
    for position, symbol, second, k, last, last_of_pass in out:
        y = [(sample(rng, style), sample(rng, style)) for _ in range(MAX_ANTENNAS)]
        fr = [[(sample(rng, style), sample(rng, style)) for _ in range(MAX_ANTENNAS)]
              for _ in range(MAX_LAYERS)]
        group = cdm_group(job["type2"], k)
        pilots = []
        for l in range(MAX_LAYERS):
            present = int(bool(job["layers"] >> l & 1) and job["layer_group"][l] == group)
            pilots.append((present, rng.randint(0, 1), rng.randint(0, 1)))
        seq = (sample(rng, 0) >> 1, sample(rng, 0) >> 1)
        stream.append((y, pilots, seq, k, position, symbol, second, last, last_of_pass, fr))
    return stream


def expected(job, stream):
    n = job["n"]
    log2 = job["log2"]
    ngroups = ((n - 1) >> log2) + 1
    ant = [bool(job["antennas"] >> a & 1) for a in range(MAX_ANTENNAS)]
    sums = [[0] * 16 for _ in range(ngroups)]
    for y, pilots, seq, k, *_rest, fr in stream:
        e = []
        for a in range(MAX_ANTENNAS):
            acc_r, acc_i = y[a]
            for l in range(MAX_LAYERS):
                present, neg_i, neg_q = pilots[l]
                if not (present and job["layers"] >> l & 1):
                    continue
                if job["dfts"]:
                    p = seq
                else:
                    p = ((1 - 2 * neg_i) << 14, (1 - 2 * neg_q) << 14)
                tr, ti = cmul(fr[l][a], p, 18, 14)
                acc_r -= tr
                acc_i -= ti
            e.append((sat(acc_r, 16), sat(acc_i, 16)))
        g = (k // 12) >> log2
        for a in range(MAX_ANTENNAS):
            if ant[a]:
                sums[g][a] += cmul(e[a], e[a], 27, 6, conj=True)[0]
        for i, (a, b) in enumerate(PAIRS):
            if ant[a] and ant[b]:
                qr, qi = cmul(e[a], e[b], 27, 6, conj=True)
                sums[g][4 + 2 * i] += qr
                sums[g][5 + 2 * i] += qi
    rprb = (4 if job["type2"] else 6) * job["cdm"]
    nsym = job["npos"] * (2 if job["double"] else 1)
    result = []
    for g in range(ngroups):
        prbs = min(n, (g + 1) << log2) - (g << log2)
        mc, bc = norm16(rprb * prbs * nsym)
        yc = recip(mc)
        r = [sat(rnd(s * yc, 15 + bc), 32) for s in sums[g]]
        diag = [min(r[a] + job["diag_load"], (1 << 31) - 1) if ant[a] else 0
                for a in range(MAX_ANTENNAS)]
        offdiag = [(r[4 + 2 * i], r[5 + 2 * i]) if ant[a] and ant[b] else (0, 0)
                   for i, (a, b) in enumerate(PAIRS)]
        result.append(pack_response(diag, offdiag))
    return result


def generate(seed, count, stim_path, expect_path, build_prbs):
    rng = random.Random(seed)
    with open(stim_path, "w") as stim, open(expect_path, "w") as expect:
        for index in range(count):
            job = make_job(rng, index, build_prbs)
            stream = entries(rng, job)
            stim.write("J %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                job["prb_start"], job["n"], job["type2"], job["cdm"], job["double"],
                job["npos"], job["log2"], job["diag_load"], job["layers"], job["antennas"],
                job["dfts"], job["abort"], rng.randint(30, 100), rng.randint(20, 100)))
            if job["abort"]:
                stream = stream[:rng.randint(1, len(stream))]
            for y, pilots, seq, k, position, symbol, second, last, last_of_pass, fr in stream:
                sc = 12 * job["prb_start"] + k
                stim.write("E %x\n" % pack_entry(y, pilots, seq, sc, symbol, second, position,
                                                 last, last_of_pass, fr))
            if job["abort"]:
                continue
            responses = expected(job, stream)
            if rng.random() < 0.5:
                # the weight unit's order, every PRB of every segment
                groups = [prb >> job["log2"] for _ in range(job["npos"]) for prb in range(job["n"])]
                groups = groups[:400]
            else:
                groups = list(range(len(responses)))
                rng.shuffle(groups)
                groups += rng.sample(groups, min(3, len(groups)))
            for g in groups:
                stim.write("R %x\n" % g)
                expect.write("%x\n" % responses[g])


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
    parser.add_argument("--max-prbs", type=int, default=MAX_PRBS)
    parser.add_argument("--stim")
    parser.add_argument("--expect")
    parser.add_argument("--got")
    args = parser.parse_args()
    if args.mode == "gen":
        generate(args.seed, args.jobs, args.stim, args.expect, args.max_prbs)
        return 0
    return check(args.expect, args.got)


if __name__ == "__main__":
    sys.exit(main())
