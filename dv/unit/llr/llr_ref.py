#!/usr/bin/env python3
"""Stimulus and expected output of the ckd_llr bench, from the LLR and Reports sections of the numerics chapter."""

import argparse
import math
import random
import sys

LAYERS = 4
SYMBOLS = 14
MASK16 = (1 << 16) - 1
NM = {1: 2, 2: 2, 4: 10, 6: 42, 8: 170}
KN = {2: 32768, 10: 6554, 42: 1560, 170: 386}
KQ = {2: 11585, 10: 25905, 42: 53090, 170: 106811}


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def sat(x, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, x))


def usat(x, n):
    return max(0, min((1 << n) - 1, x))


def signed(v, n):
    v &= (1 << n) - 1
    return v - (1 << n) if v >> (n - 1) else v


def pam_levels(q):
    """(level, bits c_0 .. c_(q-1)) for every label, from the recursion of the numerics chapter."""
    out = []
    for code in range(1 << q):
        c = [(code >> (q - 1 - j)) & 1 for j in range(q)]
        t = 1
        for j in range(q - 1, 0, -1):
            t = (1 << (q - j)) - (1 - 2 * c[j]) * t
        out.append(((1 - 2 * c[0]) * t, c))
    return out


def bit_metrics(u, q):
    table = pam_levels(q)
    out = []
    for j in range(q):
        s0 = min((abs(u - 1024 * v), v) for v, c in table if c[j] == 0)[1]
        s1 = min((abs(u - 1024 * v), v) for v, c in table if c[j] == 1)[1]
        out.append((s0 - s1) * (2 * u - 1024 * (s0 + s1)))
    return out


def shr(x, s):
    return rnd(x, s) if s >= 0 else x << -s


def gain(sinr, qm):
    """(mg, eg) of the Scaling paragraph."""
    g = sinr * KN[NM[qm]]
    if g == 0:
        return 0, 0
    eg = g.bit_length() - 12
    return usat(shr(g, eg), 12), eg


def llr_value(gain_pair, mt):
    mg, eg = gain_pair
    return min(max(rnd(mg * mt, 32 - eg), -127), 127)


def demap(x_i, x_q, sinr, qm, odd):
    nm = NM[qm]
    scale = gain(sinr, qm)
    if qm == 1:
        if odd:
            x_i, x_q = x_q, -x_i
        u_i = sat(rnd(x_i * KQ[nm], 15), 16)
        u_q = sat(rnd(x_q * KQ[nm], 15), 16)
        return [llr_value(scale, 4 * (u_i + u_q))]
    q = qm // 2
    mi = bit_metrics(sat(rnd(x_i * KQ[nm], 15), 16), q)
    mq = bit_metrics(sat(rnd(x_q * KQ[nm], 15), 16), q)
    out = []
    for j in range(q):
        out += [llr_value(scale, mi[j]), llr_value(scale, mq[j])]
    return out


def recip(x):
    if x == 1 << 15:
        return 1 << 16
    s = (x >> 9) & 63
    r0 = int(math.floor(65536 / (1 + (s + 0.5) / 64) + 0.5))
    p = x * r0
    d = ((1 << 32) - p + (1 << 15)) >> 16
    return usat((r0 * d + (1 << 14)) >> 15, 16)


LG = [int(math.floor(65536 * 10 * math.log10(1 + (i + 0.5) / 128) + 0.5)) for i in range(128)]


def dbq(v):
    if v == 0:
        return -32768
    b = v.bit_length()
    m8 = v >> (b - 8) if b > 8 else v << (8 - b)
    return rnd((b - 1) * 197283 + LG[m8 - 128], 8)


def report(job, slope, sums):
    n = job["prb_count"]
    b = n.bit_length()
    y = recip(n << (16 - b))
    fields = []
    for l in range(LAYERS):
        if not (job["layer_enable"] >> l) & 1:
            fields += [0, 0, 0, 0]
            continue
        sinr = sat(dbq(sums["sinr"][l]) - dbq(n * job["segments"]) - 6165, 16)
        rsrp = sat(dbq(sums["rsrp"][l]) - dbq(n * job["positions"] * job["antennas"]) - 22348, 16)
        timing = sat(rnd(-signed(slope[l], 24), 8), 16)
        w = sat(rnd(signed(sums["cfo"][l], 32) * y, 15 + b), 16)
        cfo = sat(rnd(w * 28000, 15), 16)
        fields += [sinr & MASK16, rsrp & MASK16, timing & MASK16, cfo & MASK16]
    return fields


def make_job(rng, index):
    dfts = index % 4 == 3
    prb_count = rng.randint(1, 273)
    if dfts:
        layer_enable = 1
        qm = [rng.choice([1, 2]), 2, 2, 2]
    else:
        layer_enable = rng.randrange(1, 16) if index % 2 else (1 << rng.randint(1, 4)) - 1
        stream_qm = [rng.choice([2, 4, 6, 8]) for _ in range(LAYERS)]
        qm = stream_qm
    antenna_enable = rng.randrange(1, 16)
    positions = rng.randint(1, 4)
    # job 5 has no data symbol, so its SINR count is zero and its SINR fields saturate high
    symbol_map = []
    for l in range(SYMBOLS):
        data = rng.randrange(2) if index != 5 else 0
        symbol_map.append((0, data, 0, rng.randrange(positions)))
    segments = len({m[3] for m in symbol_map if m[1]})
    return dict(prb_count=prb_count, layer_enable=layer_enable, antenna_enable=antenna_enable,
                qm=qm, dfts=int(dfts), positions=positions, symbol_map=symbol_map,
                segments=segments, antennas=bin(antenna_enable).count("1"))


def rounds_up(sinr, qm):
    g = sinr * KN[NM[qm]]
    return g > 0 and shr(g, g.bit_length() - 12) == 4096


def round_up_values(qm, bits):
    """sinr values whose g lies just below 2^n, in [4095.5, 4096) * 2^eg, for n in bits."""
    kn = KN[NM[qm]]
    out = []
    for n in bits:
        low = -(-((1 << n) - (1 << (n - 13))) // kn)
        high = min(((1 << n) - 1) // kn, (1 << 24) - 1)
        out += [v for v in range(low, high + 1) if rounds_up(v, qm)]
    return out


# Half of the clamped gains are the smallest ones, where fewer LLRs saturate,
# because the clamp moves a rounding in only a few percent of the LLRs.
ROUND_UP = {qm: round_up_values(qm, range(14, 40)) for qm in NM}
ROUND_UP_LOW = {qm: values[:256] for qm, values in ROUND_UP.items()}


def pick_sinr(rng, qm):
    """Mostly moderate SINR, with the ends of the gain exponent and the mantissa clamp."""
    draw = rng.random()
    if draw < 0.04:
        return 0
    if draw < 0.10:
        return rng.randint(1, 5)
    if draw < 0.14:
        return (1 << 24) - 1
    if draw < 0.17:
        return rng.choice(ROUND_UP[qm])
    if draw < 0.35:
        return rng.choice(ROUND_UP_LOW[qm])
    if draw < 0.45:
        return rng.randrange(1 << 24)
    return rng.randrange(1 << 14)


def gain_cover(job, transfers):
    """Counts of the gain corners among the enabled layers' data REs."""
    cover = dict(zero=0, below=0, top=0, clamp=0)
    for t in transfers:
        if not t["data"]:
            continue
        for l in range(LAYERS):
            if not (job["layer_enable"] >> l) & 1:
                continue
            sinr, qm = t["sinr"][l], job["qm"][l]
            mg, eg = gain(sinr, qm)
            cover["zero"] += mg == 0
            cover["below"] += sinr * KN[NM[qm]] in range(1, 1 << 11)
            cover["top"] += eg == 27
            cover["clamp"] += rounds_up(sinr, qm)
    return cover


def make_stream(rng, job):
    """Equalized transfers: symbols of random length, each ending with a flagged transfer."""
    transfers = []
    symbols = rng.randint(1, 4)
    loud = rng.random() < 0.3
    for sym in range(symbols):
        length = 2 * rng.randint(1, 40)
        for index in range(length):
            last = index == length - 1
            last_job = last and sym == symbols - 1
            data = 1
            if last and rng.random() < 0.3:
                data = 0
            elif not last and rng.random() < 0.02:
                # a transfer without data inside a symbol keeps the pi/2-BPSK parity
                data = 0
            draw = rng.random()
            bound = 32768 if loud or draw < 0.1 else 1024 if draw < 0.35 else 8192
            x = [(rng.randrange(-bound, bound), rng.randrange(-bound, bound)) for _ in range(LAYERS)]
            sinr = [pick_sinr(rng, job["qm"][l]) for l in range(LAYERS)]
            if not data:
                x = [(0, 0)] * LAYERS
                sinr = [0] * LAYERS
            transfers.append(dict(x=x, sinr=sinr, sym=sym, data=data, last=int(last),
                                  last_job=int(last_job)))
    slope = [rng.randrange(1 << 24) for _ in range(LAYERS)]
    # the most negative slope gives the largest timing offset, which saturates
    slope[0] = 1 << 23 if rng.random() < 0.2 else slope[0]
    zero = rng.random() < 0.15
    sums = dict(rsrp=[0 if zero else rng.randrange(1 << rng.randint(1, 48)) for _ in range(LAYERS)],
                cfo=[rng.randrange(1 << 32) for _ in range(LAYERS)],
                sinr=[0 if zero else rng.randrange(1 << rng.randint(1, 40)) for _ in range(LAYERS)])
    return transfers, slope, sums


def expected(job, transfers):
    out = []
    odd = 0
    for t in transfers:
        if t["data"]:
            bytes_out = []
            for l in range(LAYERS):
                llrs = [0] * 8
                if (job["layer_enable"] >> l) & 1:
                    values = demap(t["x"][l][0], t["x"][l][1], t["sinr"][l], job["qm"][l], odd)
                    llrs[:len(values)] = values
                bytes_out += [v & 255 for v in llrs]
            out.append(["L", 1, t["last_job"]] + bytes_out)
            odd ^= 1
        elif t["last_job"]:
            out.append(["L", 0, 1] + [0] * 32)
        if t["last"]:
            odd = 0
    return out


def fmt(values):
    return " ".join(v if isinstance(v, str) else format(v, "x") for v in values)


def generate(args):
    rng = random.Random(args.seed)
    stim = []
    expect = []
    cover = dict(zero=0, below=0, top=0, clamp=0)
    for index in range(args.jobs):
        job = make_job(rng, index)
        transfers, slope, sums = make_stream(rng, job)
        out = expected(job, transfers)
        # one job in each run is flushed part way, one is cut by a reset, and
        # neither expects output
        abort = rng.randrange(5, 60) if index in (1, 2) else 0
        # the last job runs every stream at full rate to measure throughput
        rates = [100, 100, 100] if index == args.jobs - 1 else \
            [rng.randint(30, 100), rng.randint(30, 100), rng.randint(30, 100)]
        stim.append(fmt(["J", job["prb_count"], job["layer_enable"], job["antenna_enable"],
                         job["dfts"], job["positions"], *job["qm"], len(transfers), len(out),
                         *rates, abort, int(index == 2)]))
        for l, m in enumerate(job["symbol_map"]):
            stim.append(fmt(["M", l, *m]))
        stim.append(fmt(["S"] + slope + sums["rsrp"] + sums["cfo"] + sums["sinr"]))
        for t in transfers:
            stim.append(fmt(["E", t["sym"], t["data"], t["last"], t["last_job"]] +
                            [v & MASK16 for xy in t["x"] for v in xy] + t["sinr"]))
        if not abort:
            expect += [fmt(line) for line in out]
            expect.append(fmt(["R"] + report(job, slope, sums)))
            for key, count in gain_cover(job, transfers).items():
                cover[key] += count
    print("gain corners: " + ", ".join(f"{key} {count}" for key, count in cover.items()))
    missing = [key for key, count in cover.items() if count == 0]
    if missing:
        print("FAIL: no checked RE reaches the gain corner " + ", ".join(missing))
        return 1
    with open(args.stim, "w") as f:
        f.write("\n".join(stim) + "\nX\n")
    with open(args.expect, "w") as f:
        f.write("\n".join(expect) + "\n")
    return 0


def check(args):
    def parse(path):
        with open(path) as f:
            return [[v if v in ("L", "R") else int(v, 16) for v in line.split()]
                    for line in f if line.strip()]
    expect = parse(args.expect)
    got = parse(args.got)
    errors = 0
    for index, (e, g) in enumerate(zip(expect, got)):
        if e != g:
            errors += 1
            if errors <= 5:
                print(f"mismatch at line {index}:\n  expected {fmt(e)}\n  got      {fmt(g)}")
    if len(expect) != len(got):
        print(f"expected {len(expect)} lines, got {len(got)}")
        errors += 1
    if errors:
        print(f"FAIL: {errors} mismatches")
        return 1
    print(f"PASS: {len(got)} lines match")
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
        return generate(args)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
