#!/usr/bin/env python3
"""Stimulus and expected output of the ckd_eq bench, from the Equalizer section of the numerics chapter."""

import argparse
import math
import random
import sys

LAYERS = 4
ANTENNAS = 4
SYMBOLS = 14
MASK16 = (1 << 16) - 1
MASK24 = (1 << 24) - 1


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def shr(x, s):
    return rnd(x, s) if s >= 0 else x * (1 << -s)


def sat(x, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, x))


def cmul(ar, ai, br, bi, width, shift):
    return (sat(rnd(ar * br - ai * bi, shift), width), sat(rnd(ai * br + ar * bi, shift), width))


SINE = [int(math.floor(32767 * math.sin(math.pi * k / 512) + 0.5)) for k in range(257)]


def quarter_lookup(i):
    q, j = i >> 8, i & 255
    return [SINE[j], SINE[256 - j], -SINE[j], -SINE[256 - j]][q]


def rot(phase):
    i = ((phase + 32) >> 6) & 1023
    return quarter_lookup((i + 256) & 1023), quarter_lookup(i)


def signed(v, n):
    v &= (1 << n) - 1
    return v - (1 << n) if v >> (n - 1) else v


def make_job(rng, index, full_rate):
    """A job with a consistent symbol map; positions need not follow the DMRS tables here."""
    prb_count = rng.choice([1, 2, 3, 5, 7])
    # one job reaches the top words of the weight banks
    if index == 4:
        prb_count = rng.randint(257, 273)
    prb_start = rng.randrange(0, 273 - prb_count + 1)
    num_antennas = rng.randint(1, 4)
    num_layers = rng.randint(1, num_antennas)
    layer_enable = (1 << num_layers) - 1
    antenna_enable = (1 << num_antennas) - 1
    if index % 3 == 2:
        layer_enable = rng.randrange(1, 16)
        antenna_enable = rng.randrange(1, 16)
    # a full 4 x 4 job, then a 2-antenna one-layer job that must not see its lanes
    if index == 3:
        layer_enable, antenna_enable = 15, 15
    if index == 4:
        layer_enable, antenna_enable = 1, 3
    type2 = rng.randrange(2)
    cdm_no_data = rng.randint(1, 3 if type2 else 2)
    # DFT-s-OFDM: one layer, type 1 and no data in DMRS symbols
    dfts = int(index in (5, 6))
    if dfts:
        layer_enable, type2, cdm_no_data = 1, 0, 2
    double = rng.randrange(2)
    start = rng.randrange(0, 4)
    count = rng.randint(4, SYMBOLS - start)
    npos = rng.randint(1, 2 if full_rate else 4)
    if prb_count > 256:
        count = 3
        npos = 1
    width = 2 if double else 1
    pos_symbols = []
    candidates = list(range(start, start + count - width + 1))
    rng.shuffle(candidates)
    for c in candidates:
        if all(abs(c - p) > width for p in pos_symbols):
            pos_symbols.append(c)
        if len(pos_symbols) == npos:
            break
    pos_symbols.sort()
    npos = len(pos_symbols)
    time2 = [2 * p + width - 1 for p in pos_symbols]
    dmrs_has_data = cdm_no_data < (3 if type2 else 2)
    symbol_map = []
    for l in range(SYMBOLS):
        allocated = start <= l < start + count
        hit = [i for i, p in enumerate(pos_symbols) if p <= l < p + width]
        dmrs = bool(hit)
        second = dmrs and l != pos_symbols[hit[0]]
        data = allocated and (not dmrs or dmrs_has_data)
        if dmrs:
            position = hit[0]
        elif allocated:
            distances = [abs(2 * l - t) for t in time2]
            position = distances.index(min(distances))
        else:
            position = 0
        symbol_map.append((int(dmrs), int(data), int(second), position))
    # some jobs leave a position without data symbols, so segment ordinals skip it
    if index % 4 == 1 and npos > 1:
        idle = rng.randrange(npos)
        thinned = [(m[0], 0 if m[3] == idle else m[1], m[2], m[3]) for m in symbol_map]
        if any(m[1] for m in thinned):
            symbol_map = thinned
    return dict(dfts=dfts, prb_start=prb_start, prb_count=prb_count, layer_enable=layer_enable,
                antenna_enable=antenna_enable, type2=type2, cdm_no_data=cdm_no_data,
                symbol_map=symbol_map, time2=time2, npos=npos)


def make_weights(rng, job, index):
    n = job["prb_count"]
    segments = sorted({m[3] for m in job["symbol_map"] if m[1]})
    slope = [rng.randrange(1 << 24) for _ in range(LAYERS)]
    hard = index % 3 == 0 or rng.random() < 0.2
    banks = {}
    transfers = []
    for ordinal, segment in enumerate(segments):
        bank = ordinal % 2
        table = []
        for prb in range(n):
            layers = []
            for l in range(LAYERS):
                w = [(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
                     for _ in range(ANTENNAS)]
                if hard:
                    e = rng.choice([0, 1, 20, 21, rng.randrange(0, 64)])
                    bb = rng.choice([1, 2, rng.randrange(1, 25)])
                else:
                    e = rng.randrange(26, 38)
                    bb = rng.randrange(20, 25)
                ib = rng.randrange(1 << 15, 1 << 16) if rng.random() < 0.9 else rng.randrange(1 << 16)
                sinr = rng.randrange(1 << 24)
                cfo = rng.randrange(1 << 16)
                layers.append(dict(w=w, e=e, ib=ib, bb=bb, sinr=sinr, cfo=cfo))
            table.append(layers)
        order = list(range(n))
        rng.shuffle(order)
        for prb in order:
            transfers.append(("W", bank, prb, 0, table[prb]))
        sums = dict(rsrp=[rng.randrange(1 << 48) for _ in range(LAYERS)],
                    cfo=[rng.randrange(1 << 32) for _ in range(LAYERS)],
                    sinr=[rng.randrange(1 << 40) for _ in range(LAYERS)])
        header = dict(slope=slope, time2=job["time2"][segment], sums=sums,
                      mean=dict(ib=rng.randrange(1 << 16), bb=rng.randrange(16, 25),
                                sinr=rng.randrange(1 << 24)))
        transfers.append(("H", bank, 0, 1, header))
        banks[segment] = (table, header)
    return transfers, banks


def residual(job, l, k):
    if not job["symbol_map"][l][0]:
        return False
    group = ((k % 6) >> 1) if job["type2"] else (k % 2)
    return group < job["cdm_no_data"]


def make_grid(rng, job):
    n = job["prb_count"]
    data_symbols = [l for l in range(SYMBOLS) if job["symbol_map"][l][1]]
    grid = []
    loud = rng.random() < 0.3
    for index, l in enumerate(data_symbols):
        for k in range(12 * n):
            bound = 32768 if loud or rng.random() < 0.05 else 2048
            re = [(rng.randrange(-bound, bound), rng.randrange(-bound, bound))
                  for _ in range(ANTENNAS)]
            last = k == 12 * n - 1
            last_job = last and index == len(data_symbols) - 1
            grid.append(dict(sc=12 * job["prb_start"] + k, k=k, symbol=l,
                             position=job["symbol_map"][l][3], first=int(k == 0),
                             last=int(last), last_of_job=int(last_job), re=re))
    return grid


def expected(job, banks, grid):
    out = []
    for g in grid:
        l, k = g["symbol"], g["k"]
        drop = residual(job, l, k)
        if drop and not (g["last"] or g["last_of_job"]):
            continue
        table, header = banks[g["position"]]
        x = [(0, 0)] * LAYERS
        sinr = [0] * LAYERS
        if not drop:
            for layer in range(LAYERS):
                if not (job["layer_enable"] >> layer) & 1:
                    continue
                entry = dict(table[k // 12][layer])
                if job["dfts"]:
                    entry.update(header["mean"])
                acc_r = acc_i = 0
                for a in range(ANTENNAS):
                    if (job["antenna_enable"] >> a) & 1:
                        pr, pi = cmul(entry["w"][a][0], entry["w"][a][1], g["re"][a][0],
                                      g["re"][a][1], 33, 0)
                        acc_r += pr
                        acc_i += pi
                ur = sat(shr(acc_r, entry["e"] - 20), 24)
                ui = sat(shr(acc_i, entry["e"] - 20), 24)
                o_r = sat(shr(ur * entry["ib"], entry["bb"] - 1), 16)
                o_i = sat(shr(ui * entry["ib"], entry["bb"] - 1), 16)
                phi = (header["slope"][layer] * k) & MASK24
                ramp = ((128 - phi) & MASK24) >> 8
                psi = (ramp - signed(entry["cfo"], 16) * (2 * l - header["time2"])) & MASK16
                c, s = rot(psi)
                x[layer] = cmul(o_r, o_i, c, s, 16, 15)
                sinr[layer] = entry["sinr"]
        line = ["O", l, int(not drop), g["last"], g["last_of_job"]]
        line += [v & MASK16 for xy in x for v in xy] + sinr
        if g["last_of_job"]:
            line += header["slope"]
            for key in ("rsrp", "cfo", "sinr"):
                line += header["sums"][key]
        out.append(line)
    return out


def fmt(values):
    return " ".join(v if isinstance(v, str) else format(v, "x") for v in values)


def generate(args):
    rng = random.Random(args.seed)
    stim = []
    expect = []
    for index in range(args.jobs):
        job = make_job(rng, index, index == args.jobs - 1)
        transfers, banks = make_weights(rng, job, index)
        grid = make_grid(rng, job)
        out = expected(job, banks, grid)
        # one job in each run is flushed part way, one is cut by a reset, and
        # neither expects output
        abort = rng.randrange(20, 400) if index in (1, 2) else 0
        abort_by_reset = int(index == 2)
        # the last job runs every stream at full rate to measure throughput
        rates = [100, 100, 100] if index == args.jobs - 1 else \
            [rng.randint(30, 100), rng.randint(30, 100), rng.randint(30, 100)]
        stim.append(fmt(["J", job["prb_start"], job["prb_count"], job["layer_enable"],
                         job["antenna_enable"], job["type2"], job["cdm_no_data"],
                         len(transfers), len(grid), len(out), abort,
                         *rates, abort_by_reset, job["dfts"]]))
        for l, m in enumerate(job["symbol_map"]):
            stim.append(fmt(["M", l, *m]))
        for kind, bank, prb, is_header, body in transfers:
            if kind == "W":
                values = []
                for entry in body:
                    values += [entry["e"], entry["ib"], entry["bb"], entry["sinr"], entry["cfo"]]
                    values += [v & MASK16 for w in entry["w"] for v in w]
                stim.append(fmt(["W", bank, prb] + values))
            else:
                values = [body["time2"]] + body["slope"]
                for key in ("rsrp", "cfo", "sinr"):
                    values += body["sums"][key]
                values += [body["mean"]["ib"], body["mean"]["bb"], body["mean"]["sinr"]]
                stim.append(fmt(["H", bank] + values))
        for g in grid:
            stim.append(fmt(["G", g["sc"], g["symbol"], g["position"], g["first"], g["last"],
                             g["last_of_job"]] + [v & MASK16 for re in g["re"] for v in re]))
        if not abort:
            expect += [fmt(line) for line in out]
    with open(args.stim, "w") as f:
        f.write("\n".join(stim) + "\nX\n")
    with open(args.expect, "w") as f:
        f.write("\n".join(expect) + "\n")


def check(args):
    with open(args.expect) as f:
        expect = [line.split() for line in f if line.strip()]
    with open(args.got) as f:
        got = [line.split() for line in f if line.strip()]
    errors = 0
    for index, (e, g) in enumerate(zip(expect, got)):
        if [int(v, 16) if v != "O" else v for v in e] != [int(v, 16) if v != "O" else v for v in g]:
            errors += 1
            if errors <= 5:
                print(f"mismatch at output {index}:\n  expected {' '.join(e)}\n  got      {' '.join(g)}")
    if len(expect) != len(got):
        print(f"expected {len(expect)} outputs, got {len(got)}")
        errors += 1
    if errors:
        print(f"FAIL: {errors} mismatches")
        return 1
    print(f"PASS: {len(got)} outputs match")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--stim")
    parser.add_argument("--expect")
    parser.add_argument("--got")
    args = parser.parse_args()
    if args.mode == "gen":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
