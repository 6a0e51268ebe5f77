#!/usr/bin/env python3
"""Stimulus and expected output of the ckd_eq bench, from the Equalizer and PT-RS phase sections of the
numerics chapter and the PT-RS section of the interface chapter."""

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


def bitlen(v):
    return v.bit_length()


CORDIC_ANGLE = [int(math.floor(65536 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5)) for i in range(14)]


def cordic_angle(x, y):
    """Vectoring CORDIC of the shared operators section, angle only."""
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 15
    for i in range(14):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ANGLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ANGLE[i]
    return z & MASK16


def correlation_angle(c_r, c_i):
    if c_r == 0 and c_i == 0:
        return 0
    s = max(0, bitlen(abs(c_r) | abs(c_i)) - 15)
    return cordic_angle(c_r >> s, c_i >> s)


def fraction(n, d):
    # round(2^15 n / d), half up
    return ((n << 16) + d) // (2 * d)


def ptrs_symbol_mask(symbol_map, allocated, time_density):
    """l_ref procedure: a non-DMRS symbol at a multiple of L from the latest DMRS symbol before it."""
    mask = 0
    for l in allocated:
        if symbol_map[l][0]:
            continue
        earlier = [m for m in allocated if m < l and symbol_map[m][0]]
        l_ref = max(earlier) if earlier else allocated[0]
        if (l - l_ref) % time_density == 0:
            mask |= 1 << l
    return mask


def port_prbs(port, prb_count):
    step = 4 if port["density4"] else 2
    return list(range(port["rb_offset"], prb_count, step))


def interpolated_cpe(job, table, port, l_d):
    """cpe_p(l_d) from the reference points of the data symbol's segment."""
    symbol_map = job["symbol_map"]
    segment = symbol_map[l_d][3]
    points = [m for m in range(SYMBOLS)
              if (symbol_map[m][0] or (job["ports"][port]["symbols"] >> m) & 1)
              and symbol_map[m][3] == segment]

    def value(m):
        return 0 if symbol_map[m][0] else table[(m, port)]

    earlier = [m for m in points if m <= l_d]
    later = [m for m in points if m >= l_d]
    if earlier and later and earlier[-1] != later[0]:
        r0, r1 = earlier[-1], later[0]
        d = signed(value(r1) - value(r0), 16)
        f = fraction(l_d - r0, r1 - r0)
        return (value(r0) + rnd(d * f, 15)) & MASK16
    if earlier:
        return value(earlier[-1])
    if later:
        return value(later[0])
    return 0


def build_symbol_map(start, count, pos_symbols, width, dmrs_has_data):
    time2 = [2 * p + width - 1 for p in pos_symbols]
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
    return symbol_map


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
    symbol_map = build_symbol_map(start, count, pos_symbols, width, dmrs_has_data)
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


PASS_DATA = 2
PASS_PTRS = 3


def no_ptrs(job):
    job.update(ptrs=0, ports=[dict(enable=0, layer=0, stream=0, own=0, density4=0, re_offset=0,
                                   rb_offset=0, prbs=0, symbols=0) for _ in range(4)],
               take=0, take_port=[0] * LAYERS)
    return job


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
                             last=int(last), last_of_job=int(last_job), re=re,
                             pass_=PASS_DATA, prb=k // 12, port=0, layer_data=15))
    return grid


def ptrs_res(job, t):
    """PT-RS REs of symbol t in gather order: allocation PRB ascending, then port ascending."""
    res = []
    for n in range(job["prb_count"]):
        for p, port in enumerate(job["ports"]):
            if port["enable"] and (port["symbols"] >> t) & 1 and n in port_prbs(port, job["prb_count"]):
                res.append((n, p))
    return res


def gather_order(job):
    """PT-RS symbols are issued before the first data symbol that needs them."""
    symbol_map = job["symbol_map"]
    all_ptrs = 0
    for port in job["ports"]:
        if port["enable"]:
            all_ptrs |= port["symbols"]
    order = []
    issued = set()
    for l in [m for m in range(SYMBOLS) if symbol_map[m][1]]:
        need = -1
        for port in job["ports"]:
            if not port["enable"]:
                continue
            ahead = [t for t in range(l, SYMBOLS) if (port["symbols"] >> t) & 1
                     and symbol_map[t][3] == symbol_map[l][3]]
            if ahead:
                need = max(need, ahead[0])
        for t in range(SYMBOLS):
            if (all_ptrs >> t) & 1 and t not in issued and t <= need:
                order.append((PASS_PTRS, t))
                issued.add(t)
        order.append((PASS_DATA, l))
    assert issued == {t for t in range(SYMBOLS) if (all_ptrs >> t) & 1}
    return order


def make_ptrs_grid(rng, job, signal):
    """Grid and reference streams of a PT-RS job. signal(layer, l, k, reference) gives the RE of the
    layer's own antenna, or None for random REs on every antenna."""
    n = job["prb_count"]
    symbol_map = job["symbol_map"]
    references = {(p, i): (rng.randrange(2), rng.randrange(2)) for p in range(4) for i in range(n)}
    ptrs_at = {}
    for p, port in enumerate(job["ports"]):
        if port["enable"]:
            for t in range(SYMBOLS):
                if (port["symbols"] >> t) & 1:
                    for prb in port_prbs(port, n):
                        ptrs_at.setdefault((t, 12 * prb + port["re_offset"]), []).append(p)
    values = {}
    for l in range(SYMBOLS):
        if not symbol_map[l][1]:
            continue
        for k in range(12 * n):
            re = []
            for a in range(ANTENNAS):
                if signal is None or a >= LAYERS or not (job["layer_enable"] >> a) & 1:
                    re.append((rng.randrange(-4096, 4096), rng.randrange(-4096, 4096)))
                    continue
                reference = None
                for p in ptrs_at.get((l, k), []):
                    if job["ports"][p]["layer"] == a:
                        reference = references[(p, k // 12)]
                re.append(signal(a, l, k, reference))
            values[(l, k)] = re
    grid = []
    refs = []
    order = gather_order(job)
    data_symbols = [l for kind, l in order if kind == PASS_DATA]
    for kind, l in order:
        position = symbol_map[l][3]
        if kind == PASS_PTRS:
            res = ptrs_res(job, l)
            for index, (prb, p) in enumerate(res):
                k = 12 * prb + job["ports"][p]["re_offset"]
                neg = references[(p, prb)]
                grid.append(dict(sc=12 * job["prb_start"] + k, k=k, symbol=l, position=position,
                                 first=int(index == 0), last=0, last_of_job=0, re=values[(l, k)],
                                 pass_=PASS_PTRS, prb=prb, port=p, layer_data=15, neg=neg))
                refs.append((neg[0], neg[1], p, l, 0))
            grid.append(dict(sc=0, k=0, symbol=l, position=position, first=int(not res), last=1,
                             last_of_job=0, re=[(0, 0)] * ANTENNAS, pass_=PASS_PTRS, prb=0, port=0,
                             layer_data=15))
            refs.append((0, 0, 0, l, 1))
            continue
        for k in range(12 * n):
            removed = 0
            for p in ptrs_at.get((l, k), []):
                removed |= job["ports"][p]["own"]
            last = k == 12 * n - 1
            grid.append(dict(sc=12 * job["prb_start"] + k, k=k, symbol=l, position=position,
                             first=int(k == 0), last=int(last),
                             last_of_job=int(last and l == data_symbols[-1]), re=values[(l, k)],
                             pass_=PASS_DATA, prb=k // 12, port=0, layer_data=15 & ~removed))
    return grid, refs


def equalize(job, banks, g, layer, k, cpe):
    table, header = banks[g["position"]]
    entry = dict(table[k // 12][layer])
    if job["dfts"]:
        entry.update(header["mean"])
    acc_r = acc_i = 0
    for a in range(ANTENNAS):
        if (job["antenna_enable"] >> a) & 1:
            pr, pi = cmul(entry["w"][a][0], entry["w"][a][1], g["re"][a][0], g["re"][a][1], 33, 0)
            acc_r += pr
            acc_i += pi
    ur = sat(shr(acc_r, entry["e"] - 20), 24)
    ui = sat(shr(acc_i, entry["e"] - 20), 24)
    o_r = sat(shr(ur * entry["ib"], entry["bb"] - 1), 16)
    o_i = sat(shr(ui * entry["ib"], entry["bb"] - 1), 16)
    phi = (header["slope"][layer] * k) & MASK24
    ramp = ((128 - phi) & MASK24) >> 8
    psi = (ramp - signed(entry["cfo"], 16) * (2 * g["symbol"] - header["time2"]) - cpe) & MASK16
    c, s = rot(psi)
    return cmul(o_r, o_i, c, s, 16, 15), entry["sinr"]


def expected(job, banks, grid):
    out = []
    angles = []
    table = {}
    sums = {}
    cpe_of = {}
    for g in grid:
        l = g["symbol"]
        if g["pass_"] == PASS_PTRS:
            if not g["last"]:
                p = g["port"]
                x, _ = equalize(job, banks, g, job["ports"][p]["layer"], g["k"], 0)
                a, b = 1 - 2 * g["neg"][0], 1 - 2 * g["neg"][1]
                c_r, c_i = sums.get(p, (0, 0))
                sums[p] = (c_r + x[0] * a + x[1] * b, c_i + x[1] * a - x[0] * b)
                continue
            for p, port in enumerate(job["ports"]):
                if port["enable"] and (port["symbols"] >> l) & 1:
                    table[(l, p)] = correlation_angle(*sums.get(p, (0, 0)))
                    angles.append(["C", l, p, table[(l, p)]])
            sums = {}
            continue
        k = g["k"]
        if job["ptrs"] and g["first"]:
            for layer in range(LAYERS):
                take = (job["take"] >> layer) & 1 and (job["layer_enable"] >> layer) & 1
                value = interpolated_cpe(job, table, job["take_port"][layer], l) if take else 0
                angles.append(["I", l, layer, value])
        drop = residual(job, l, k)
        if drop and not (g["last"] or g["last_of_job"]):
            continue
        table_w, header = banks[g["position"]]
        x = [(0, 0)] * LAYERS
        sinr = [0] * LAYERS
        if not drop:
            for layer in range(LAYERS):
                if not (job["layer_enable"] >> layer) & 1:
                    continue
                cpe = 0
                if job["ptrs"] and (job["take"] >> layer) & 1:
                    cpe = interpolated_cpe(job, table, job["take_port"][layer], l)
                    cpe_of[(l, layer)] = cpe
                x[layer], sinr[layer] = equalize(job, banks, g, layer, k, cpe)
        line = ["O", l, int(not drop), g["last"], g["last_of_job"]]
        line += [v & MASK16 for xy in x for v in xy] + sinr
        line += [g["layer_data"]]
        if g["last_of_job"]:
            line += header["slope"]
            for key in ("rsrp", "cfo", "sinr"):
                line += header["sums"][key]
        out.append(line)
    return out, angles, table, cpe_of


def identity_weights(rng, job, slope_zero=True):
    """Layer l takes antenna l unchanged: W = 2^14 on its own antenna, E = 34, ib = 2^15, bb = 16."""
    segments = sorted({m[3] for m in job["symbol_map"] if m[1]})
    transfers = []
    banks = {}
    for ordinal, segment in enumerate(segments):
        bank = ordinal % 2
        table = []
        for prb in range(job["prb_count"]):
            layers = []
            for l in range(LAYERS):
                w = [((1 << 14) if a == l else 0, 0) for a in range(ANTENNAS)]
                layers.append(dict(w=w, e=34, ib=1 << 15, bb=16, sinr=rng.randrange(1 << 24), cfo=0))
            table.append(layers)
            transfers.append(("W", bank, prb, 0, layers))
        sums = dict(rsrp=[rng.randrange(1 << 48) for _ in range(LAYERS)],
                    cfo=[rng.randrange(1 << 32) for _ in range(LAYERS)],
                    sinr=[rng.randrange(1 << 40) for _ in range(LAYERS)])
        header = dict(slope=[0] * LAYERS if slope_zero else [rng.randrange(1 << 24) for _ in range(LAYERS)],
                      time2=job["time2"][segment], sums=sums,
                      mean=dict(ib=0, bb=16, sinr=0))
        transfers.append(("H", bank, 0, 1, header))
        banks[segment] = (table, header)
    return transfers, banks


def ptrs_job(rng, dmrs_symbols, prb_count, layer_enable, antenna_enable, ports, take_port,
             streams, start=0, count=SYMBOLS, double=0, cdm_no_data=2, type2=0):
    """ports: list of (layer, K, L, re_offset, rb_offset); take_port: port per layer or None."""
    width = 2 if double else 1
    dmrs_has_data = cdm_no_data < (3 if type2 else 2)
    symbol_map = build_symbol_map(start, count, dmrs_symbols, width, dmrs_has_data)
    allocated = list(range(start, start + count))
    job = dict(dfts=0, prb_start=rng.randrange(0, 273 - prb_count + 1), prb_count=prb_count,
               layer_enable=layer_enable, antenna_enable=antenna_enable, type2=type2,
               cdm_no_data=cdm_no_data, symbol_map=symbol_map,
               time2=[2 * p + width - 1 for p in dmrs_symbols], npos=len(dmrs_symbols))
    job = no_ptrs(job)
    job["ptrs"] = 1
    for p, (layer, density, time_density, re_offset, rb_offset) in enumerate(ports):
        own = sum(1 << i for i in range(LAYERS)
                  if (layer_enable >> i) & 1 and streams[i] == streams[layer])
        port = dict(enable=1, layer=layer, stream=streams[layer], own=own, density4=int(density == 4),
                    re_offset=re_offset, rb_offset=rb_offset, prbs=0,
                    symbols=ptrs_symbol_mask(symbol_map, allocated, time_density))
        port["prbs"] = len(port_prbs(port, prb_count))
        job["ports"][p] = port
    for layer, port in enumerate(take_port):
        if port is not None:
            job["take"] |= 1 << layer
            job["take_port"][layer] = port
    return job


def random_ptrs_job(rng):
    prb_count = rng.choice([1, 2, 3, 4, 6, 9])
    num_antennas = rng.randint(1, 4)
    num_layers = rng.randint(1, num_antennas)
    layer_enable = (1 << num_layers) - 1
    antenna_enable = (1 << num_antennas) - 1
    double = rng.randrange(2)
    width = 2 if double else 1
    type2 = rng.randrange(2)
    cdm_no_data = rng.randint(1, 3 if type2 else 2)
    start = rng.randrange(0, 3)
    count = rng.randint(6, SYMBOLS - start)
    candidates = list(range(start, start + count - width + 1))
    rng.shuffle(candidates)
    dmrs = []
    for c in candidates:
        if all(abs(c - p) > width + 1 for p in dmrs):
            dmrs.append(c)
        if len(dmrs) == rng.randint(1, 4):
            break
    dmrs.sort()
    streams = [rng.randrange(2) for _ in range(LAYERS)]
    layers = [i for i in range(LAYERS) if (layer_enable >> i) & 1]
    rng.shuffle(layers)
    nports = rng.randint(1, len(layers))
    ports = []
    for layer in layers[:nports]:
        density = rng.choice([2, 4])
        ports.append((layer, density, rng.choice([1, 2, 4]), rng.randrange(12),
                      rng.randrange(min(density, prb_count))))
    take_port = []
    for i in range(LAYERS):
        own = [p for p, port in enumerate(ports) if streams[port[0]] == streams[i]]
        take_port.append(rng.choice(own) if own and (i in layers) and rng.random() < 0.8 else None)
    return ptrs_job(rng, dmrs, prb_count, layer_enable, antenna_enable, ports, take_port, streams,
                    start=start, count=count, double=double, cdm_no_data=cdm_no_data, type2=type2)


def drift_signal(job, drifts, amplitude=1 << 12, seed=0):
    """Each layer's symbols turn by its own phase per symbol from the segment's DMRS symbol."""
    rng = random.Random(seed)
    data = {}
    dmrs_of = {}
    for l in range(SYMBOLS):
        dmrs_of[l] = [m for m in range(SYMBOLS) if job["symbol_map"][m][0]
                      and job["symbol_map"][m][3] == job["symbol_map"][l][3]][0]

    def theta(layer, l):
        return drifts[layer](l, dmrs_of[l])

    def signal(layer, l, k, reference):
        if reference is None:
            s = data.setdefault((layer, l, k), (rng.choice([-1, 1]), rng.choice([-1, 1])))
        else:
            s = (1 - 2 * reference[0], 1 - 2 * reference[1])
        z = complex(*s) * amplitude * complex(math.cos(theta(layer, l)), math.sin(theta(layer, l)))
        return (int(round(z.real)), int(round(z.imag)))

    return signal, theta, data


def wrap(angle):
    return (angle + math.pi) % (2 * math.pi) - math.pi


def self_check(job, banks, grid, table, theta, data, label):
    """The model against the injected phases: each PT-RS symbol's CPE is recovered, and each data
    symbol keeps only the phase that the interpolation of the true phases leaves."""
    turn = 2 * math.pi / 65536
    errors = []
    def truth_of(p, t):
        # a port without a PT-RS RE in the allocation measures nothing, and its CPE is 0
        return theta(job["ports"][p]["layer"], t) if job["ports"][p]["prbs"] else 0.0

    for (t, p), value in table.items():
        if abs(wrap(signed(value, 16) * turn - truth_of(p, t))) > 0.01:
            errors.append(f"{label}: CPE of port {p} at symbol {t} is {signed(value, 16) * turn:.4f}, "
                          f"injected {wrap(truth_of(p, t)):.4f}")
    residual_sum = {}
    for g in grid:
        if g["pass_"] != PASS_DATA or residual(job, g["symbol"], g["k"]):
            continue
        for layer in range(LAYERS):
            if not (job["take"] >> layer) & 1 or not (g["layer_data"] >> layer) & 1:
                continue
            x, _ = equalize(job, banks, g, layer, g["k"],
                            interpolated_cpe(job, table, job["take_port"][layer], g["symbol"]))
            s = data[(layer, g["symbol"], g["k"])]
            key = (g["symbol"], layer)
            residual_sum[key] = residual_sum.get(key, 0) + complex(*x) * complex(*s).conjugate()
    for (l, layer), z in residual_sum.items():
        port = job["take_port"][layer]
        truth = {t: truth_of(port, t) for t in range(SYMBOLS) if (job["ports"][port]["symbols"] >> t) & 1}
        ideal = ideal_cpe(job, truth, port, l)
        want = wrap(theta(layer, l) - ideal)
        if abs(wrap(math.atan2(z.imag, z.real) - want)) > 0.02:
            errors.append(f"{label}: symbol {l} layer {layer} keeps {math.atan2(z.imag, z.real):.4f} rad, "
                          f"expected {want:.4f}")
    return errors


def ideal_cpe(job, truth, port, l_d):
    """Interpolation of the true phases in floating point, the shorter way round."""
    symbol_map = job["symbol_map"]
    segment = symbol_map[l_d][3]
    points = [m for m in range(SYMBOLS) if (symbol_map[m][0] or m in truth) and symbol_map[m][3] == segment]

    def value(m):
        return 0.0 if symbol_map[m][0] else truth[m]

    earlier = [m for m in points if m <= l_d]
    later = [m for m in points if m >= l_d]
    if earlier and later and earlier[-1] != later[0]:
        r0, r1 = earlier[-1], later[0]
        return value(r0) + wrap(value(r1) - value(r0)) * (l_d - r0) / (r1 - r0)
    if earlier:
        return value(earlier[-1])
    if later:
        return value(later[0])
    return 0.0


def directed_ptrs_jobs(rng):
    """PT-RS cases with identity weights and known injected phases, then random ones."""
    cases = []

    def linear(drift):
        return lambda l, dmrs: drift * (l - dmrs)

    all_four = (1 << 4) - 1
    # drift across DMRS at 2, 5, 8, 11 with L = 2, then DMRS at 2, 11 with L = 4
    for drift in (0.1, 1.2):
        job = ptrs_job(rng, [2, 5, 8, 11], 4, 1, 1, [(0, 2, 2, 3, 1)], [0], [0] * LAYERS)
        cases.append((f"dmrs 2 5 8 11, L = 2, drift {drift}", job, [linear(drift)] * LAYERS))
    for drift in (0.1, 0.7):
        job = ptrs_job(rng, [2, 11], 5, 3, 3, [(0, 2, 4, 7, 0)], [0, None], [0, 1, 0, 0])
        cases.append((f"dmrs 2 11, L = 4, drift {drift}", job, [linear(drift), linear(-0.3)] + [None] * 2))
    # one DMRS symbol and L = 2, a drift at which the phase wraps between reference points
    job = ptrs_job(rng, [2], 3, 1, 1, [(0, 4, 2, 0, 0)], [0], [0] * LAYERS)
    cases.append(("dmrs 2, L = 2, drift 1.2 wraps", job, [linear(1.2)] * LAYERS))
    # a known phase per symbol, L = 1, four ports, one per layer; layers 0 and 1 share a stream and
    # its phase, and layer 1 takes layer 0's port
    phases = [[rng.uniform(-math.pi, math.pi) for _ in range(SYMBOLS)] for _ in range(LAYERS)]
    phases[1] = phases[0]
    job = ptrs_job(rng, [2, 11], 6, all_four, all_four,
                   [(0, 2, 1, 0, 1), (1, 4, 1, 5, 2), (2, 2, 1, 11, 0), (3, 4, 1, 5, 3)],
                   [0, 0, 2, 3], [0, 0, 1, 2])
    cases.append(("four ports, a known phase per symbol", job,
                  [lambda l, dmrs, i=i: phases[i][l] if l != dmrs else 0.0 for i in range(LAYERS)]))
    # one PRB with K = 2 and k_ref^RB = 1: every PT-RS symbol has its terminator only
    job = ptrs_job(rng, [2], 1, 1, 1, [(0, 2, 1, 4, 1)], [0], [0] * LAYERS)
    cases.append(("PT-RS symbols without a PT-RS RE", job, [linear(0.1)] * LAYERS))
    # DMRS at 3 and L = 4 from symbol 0, so reference points 3 symbols apart, with nearly half a
    # turn between them
    job = ptrs_job(rng, [3], 2, 1, 1, [(0, 2, 4, 9, 0)], [0], [0] * LAYERS)
    cases.append(("dmrs 3, L = 4, drift 0.75", job, [linear(0.75)] * LAYERS))
    # two layers without a port beside one with a port
    job = ptrs_job(rng, [3, 10], 3, 7, 7, [(1, 2, 2, 6, 0)], [None, 0, None], [0, 1, 2, 0])
    cases.append(("layers 0 and 2 without a port", job, [linear(0.2), linear(0.15), linear(-0.1), None]))
    return cases


def fmt(values):
    return " ".join(v if isinstance(v, str) else format(v, "x") for v in values)


def write_job(stim, job, transfers, grid, refs, out_count, abort, rates, abort_by_reset, abort_grid):
    stim.append(fmt(["J", job["prb_start"], job["prb_count"], job["layer_enable"],
                     job["antenna_enable"], job["type2"], job["cdm_no_data"],
                     len(transfers), len(grid), out_count, abort,
                     *rates, abort_by_reset, job["dfts"], job["ptrs"], job["take"],
                     sum(p << (2 * i) for i, p in enumerate(job["take_port"])), len(refs),
                     abort_grid]))
    for l, m in enumerate(job["symbol_map"]):
        stim.append(fmt(["M", l, *m]))
    for p, port in enumerate(job["ports"]):
        stim.append(fmt(["P", p, port["enable"], port["layer"], port["stream"], port["own"],
                         port["density4"], port["re_offset"], port["rb_offset"], port["prbs"],
                         port["symbols"]]))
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
                         g["last_of_job"], g["pass_"], g["prb"], g["port"], g["layer_data"]]
                        + [v & MASK16 for re in g["re"] for v in re]))
    for r in refs:
        stim.append(fmt(["R", *r]))


def generate(args):
    rng = random.Random(args.seed)
    stim = []
    expect = []
    for index in range(args.jobs):
        job = no_ptrs(make_job(rng, index, index == args.jobs - 1))
        transfers, banks = make_weights(rng, job, index)
        grid = make_grid(rng, job)
        out, _, _, _ = expected(job, banks, grid)
        # one job in each run is flushed part way, one is cut by a reset, and
        # neither expects output
        abort = rng.randrange(20, 400) if index in (1, 2) else 0
        abort_by_reset = int(index == 2)
        # the last job runs every stream at full rate to measure throughput
        rates = [100, 100, 100] if index == args.jobs - 1 else \
            [rng.randint(30, 100), rng.randint(30, 100), rng.randint(30, 100)]
        write_job(stim, job, transfers, grid, [], len(out), abort, rates + [100], abort_by_reset, 0)
        if not abort:
            expect += [fmt(line) for line in out]

    # PT-RS jobs draw from their own generator, so the jobs above stay as they were
    prng = random.Random(1000 + args.seed)
    failures = []
    cases = directed_ptrs_jobs(prng)
    for label, job, drifts in cases:
        transfers, banks = identity_weights(prng, job)
        signal, theta, data = drift_signal(job, [d or (lambda l, dmrs: 0.0) for d in drifts],
                                           seed=prng.randrange(1 << 30))
        grid, refs = make_ptrs_grid(prng, job, signal)
        out, angles, table, _ = expected(job, banks, grid)
        failures += self_check(job, banks, grid, table, theta, data, label)
        rates = [prng.randint(40, 100) for _ in range(4)]
        write_job(stim, job, transfers, grid, refs, len(out), 0, rates, 0, 0)
        expect += [fmt(line) for line in out + angles]
    random_jobs = args.ptrs
    for index in range(random_jobs):
        job = random_ptrs_job(prng)
        while not any(port["enable"] and port["symbols"] and port["prbs"] > 1 for port in job["ports"]):
            job = random_ptrs_job(prng)
        if index == 0:
            # a PT-RS symbol without a PT-RS RE, and a port whose REs are all zero
            job["ports"][0]["rb_offset"] = job["prb_count"]
            job["ports"][0]["prbs"] = 0
        transfers, banks = make_weights(prng, job, index)
        grid, refs = make_ptrs_grid(prng, job, None)
        if index == 1:
            for g in grid:
                if g["pass_"] == PASS_PTRS and not g["last"] and g["port"] == 0:
                    g["re"] = [(0, 0)] * ANTENNAS
        out, angles, table, _ = expected(job, banks, grid)
        abort_grid = 0
        if index == 2:
            # flushed in the middle of a PT-RS symbol once its first REs are summed
            inside = [i for i in range(1, len(grid)) if grid[i]["pass_"] == PASS_PTRS
                      and grid[i - 1]["pass_"] == PASS_PTRS and not grid[i - 1]["last"]]
            abort_grid = inside[len(inside) // 2]
        full = index == random_jobs - 1
        rates = [100] * 4 if full else [prng.randint(30, 100) for _ in range(4)]
        write_job(stim, job, transfers, grid, refs, len(out), 0, rates, 0, abort_grid)
        if not abort_grid:
            expect += [fmt(line) for line in out + angles]
    for failure in failures:
        print(failure)
    if failures:
        print(f"FAIL: the model does not remove the injected phases ({len(failures)} cases)")
        sys.exit(1)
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
    # equalized outputs, CPE table writes and interpolated CPE values are each in
    # order, but not against each other
    for kind, name in (("O", "outputs"), ("C", "CPE values"), ("I", "interpolated CPE values")):
        want = [line for line in expect if line[0] == kind]
        have = [line for line in got if line[0] == kind]
        for index, (e, g) in enumerate(zip(want, have)):
            if [int(v, 16) for v in e[1:]] != [int(v, 16) for v in g[1:]]:
                errors += 1
                if errors <= 5:
                    print(f"mismatch at {kind} {index}:\n  expected {' '.join(e)}\n  got      {' '.join(g)}")
        if len(want) != len(have):
            print(f"expected {len(want)} {name}, got {len(have)}")
            errors += 1
    if errors:
        print(f"FAIL: {errors} mismatches")
        return 1
    print(f"PASS: {len(got)} outputs and CPE values match")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--ptrs", type=int, default=8, help="random PT-RS jobs after the directed ones")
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
