#!/usr/bin/env python3
"""Stimulus and expected transfers for the ckd_fint bench, from the numerics chapter."""

import argparse
import bisect
import cmath
import math
import random
import sys

CHUNK_PRBS = 2
MAX_LAYERS = 4
MAX_ANTENNAS = 4
FIR_SETS = 16
FIR_TAPS = 7
MASK24 = (1 << 24) - 1
# cycles between a pilot's last residual RE and its LS transfer in ckd_ls
LS_LAG = 4
SKID = 2
DIRECTED = 2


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


def _away(v):
    return int(math.floor(abs(v) + 0.5)) * (1 if v >= 0 else -1)


SINE = [_away(32767 * math.sin(math.pi * k / 512)) for k in range(257)]
ANGLES = [_away(65536 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(14)]


def _quarter(i):
    q, j = i >> 8, i & 255
    return [SINE[j], SINE[256 - j], -SINE[j], -SINE[256 - j]][q]


def rot(phase):
    """cos + j sin of a 16-bit phase, Q1.15."""
    i = ((phase + 32) >> 6) % 1024
    return _quarter((i + 256) % 1024), _quarter(i)


def cordic_angle(x, y):
    if x < 0:
        x, y, z = -x, -y, 1 << 15
    else:
        z = 0
    for i in range(14):
        x_old = x
        if y >= 0:
            x, y, z = x + (y >> i), y - (x_old >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x_old >> i), z - ANGLES[i]
        z &= 0xFFFF
    return z - 0x10000 if z & 0x8000 else z


def slope_of(c_re, c_im, type2):
    magnitude = abs(c_re) | abs(c_im)
    if magnitude == 0:
        return 0
    s = max(0, magnitude.bit_length() - 15)
    a = cordic_angle(c_re >> s, c_im >> s)
    return rnd(a * (10923 if type2 else 16384), 8) & MASK24


def fir_set(m, count):
    return 4 * min(m, 3) + min(count - 1 - m, 3)


def cdm_group(type2, k):
    return (k % 6) // 2 if type2 else k % 2


def random_coefficients(rng):
    style = rng.randrange(3)
    sets = []
    for _ in range(FIR_SETS):
        if style == 0:
            sets.append([rng.randint(-32768, 32767) for _ in range(FIR_TAPS)])
        elif style == 1:
            sets.append([rng.randint(-6000, 12000) for _ in range(FIR_TAPS)])
        else:
            sets.append([rng.choice([-32768, 32767, 0, 16384]) for _ in range(FIR_TAPS)])
    return sets


def make_job(rng, index, big):
    type2 = rng.random() < 0.5
    double = rng.random() < 0.4
    groups = 3 if type2 else 2
    if big:
        prb_count = rng.randint(150, 273)
    else:
        prb_count = rng.choice([1, 1, 2, 3, rng.randint(1, 12), rng.randint(1, 30)])
    layers = rng.randint(1, MAX_LAYERS)
    job = {
        'index': index,
        'type2': int(type2),
        'double': int(double),
        'cdm': rng.randint(1, groups),
        'prb_start': rng.choice([0, 273 - prb_count, rng.randint(0, 273 - prb_count)]),
        'prb_count': prb_count,
        'positions': rng.randint(1, 2 if double else 4),
        'layer_mask': rng.choice([(1 << layers) - 1, rng.randint(1, 15)]),
        'antennas': rng.randint(1, MAX_ANTENNAS),
        'coef': random_coefficients(rng),
        'stop': 0,
        'stop_after': 0,
        'full_rate': int(index % 4 == 0),
    }
    job['lambda'] = [rng.randrange(job['cdm']) for _ in range(MAX_LAYERS)]
    return job


def directed_job(rng, index):
    """Full-band jobs at full rate: the longest residual wait (type 2 pairs with every
    CDM group a residual group) and a four-position type 1 job."""
    job = make_job(rng, index, True)
    job.update({'prb_start': 0, 'prb_count': 273, 'layer_mask': 15, 'antennas': 4,
                'full_rate': 1})
    if index == 0:
        job.update({'type2': 1, 'double': 1, 'cdm': 3, 'positions': 2})
    else:
        job.update({'type2': 0, 'double': 0, 'cdm': 2, 'positions': 4})
    job['lambda'] = [rng.randrange(job['cdm']) for _ in range(MAX_LAYERS)]
    return job


def stream_order(job):
    """(symbol offset, k) of every RE of one position, in ckd_ls order."""
    n = job['prb_count']
    if not job['double']:
        return [(0, k) for k in range(12 * n)]
    order = []
    for chunk in range(0, n, CHUNK_PRBS):
        ks = range(12 * chunk, 12 * min(n, chunk + CHUNK_PRBS))
        order += [(0, k) for k in ks] + [(1, k) for k in ks]
    return order


def pilot_values(job, rng, count):
    """Despread estimates of one position, per layer and antenna, some with a real ramp."""
    style = rng.randrange(5)
    values = []
    for _ in range(MAX_LAYERS):
        lanes = []
        theta = rng.uniform(-math.pi, math.pi)
        for _ in range(MAX_ANTENNAS):
            amplitude = rng.choice([30, 900, 12000, 32767])
            phase = rng.uniform(-math.pi, math.pi)
            lane = []
            for m in range(count):
                if style == 0:
                    z = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
                elif style == 1:
                    z = (rng.choice([-32768, 32767]), rng.choice([-32768, 32767]))
                elif style == 2:
                    z = (0, 0)
                else:
                    w = amplitude * cmath.exp(1j * (theta * m + phase))
                    noise = amplitude / 8
                    z = (sat(int(round(w.real + rng.gauss(0, noise))), 16),
                         sat(int(round(w.imag + rng.gauss(0, noise))), 16))
                lane.append(z)
            lanes.append(lane)
        values.append(lanes)
    return values


def build(job, rng):
    """Stimulus items and expected transfers of one job."""
    n = job['prb_count']
    type2 = job['type2']
    spacing = 6 if type2 else 4
    per_prb = 2 if type2 else 3
    count = per_prb * n
    positions = job['positions']
    layer_on = [(job['layer_mask'] >> l) & 1 for l in range(MAX_LAYERS)]
    antenna_on = [int(a < job['antennas']) for a in range(MAX_ANTENNAS)]
    order = stream_order(job)
    place = {key: i for i, key in enumerate(order)}
    span = len(order)
    ls_items = []
    resid_items = []
    chan_out = []
    resid_out = []

    def enabled(l, a):
        return layer_on[l] and antenna_on[a]

    def ls_time(pos, m):
        """Grid index of the pilot's last RE in its pass, plus the LS lag."""
        last_k = spacing * m + spacing - 1
        second = 1 if job['double'] else 0
        return pos * span + place[(second, last_k)] + LS_LAG

    # pass 1
    corr = [[0, 0] for _ in range(MAX_LAYERS)]
    for pos in range(positions):
        d = pilot_values(job, rng, count)
        for m in range(count):
            ls_items.append({'pass': 0, 'position': pos, 'index': m, 'prb': m // per_prb,
                             'first': int(m == 0), 'last': int(m == count - 1),
                             'last_of_pass': int(m == count - 1 and pos == positions - 1),
                             'time': ls_time(pos, m), 'h': [[d[l][a][m] for a in range(MAX_ANTENNAS)]
                                                       for l in range(MAX_LAYERS)]})
        for l in range(MAX_LAYERS):
            for a in range(MAX_ANTENNAS):
                if not enabled(l, a):
                    continue
                for m in range(count - 1):
                    re, im = cmul(d[l][a][m + 1], d[l][a][m], 33, 0, conj=True)
                    corr[l][0] += re
                    corr[l][1] += im
    slope = [slope_of(corr[l][0], corr[l][1], type2) for l in range(MAX_LAYERS)]

    # pass 2
    for pos in range(positions):
        d = pilot_values(job, rng, count)
        f = [[[(0, 0)] * count for _ in range(MAX_ANTENNAS)] for _ in range(MAX_LAYERS)]
        for l in range(MAX_LAYERS):
            for a in range(MAX_ANTENNAS):
                if not enabled(l, a):
                    continue
                for m in range(count):
                    c = job['coef'][fir_set(m, count)]
                    acc_re = acc_im = 0
                    for t in range(FIR_TAPS):
                        j = m + t - 3
                        if 0 <= j < count:
                            acc_re += c[t] * d[l][a][j][0]
                            acc_im += c[t] * d[l][a][j][1]
                    f[l][a][m] = (sat(rnd(acc_re, 15), 16), sat(rnd(acc_im, 15), 16))
        for m in range(count):
            ls_items.append({'pass': 1, 'position': pos, 'index': m, 'prb': m // per_prb,
                             'first': int(m == 0), 'last': int(m == count - 1),
                             'last_of_pass': int(m == count - 1 and pos == positions - 1),
                             'time': ls_time(pos, m), 'h': [[d[l][a][m] for a in range(MAX_ANTENNAS)]
                                                       for l in range(MAX_LAYERS)]})
        for prb in range(n):
            h = [[(0, 0)] * MAX_ANTENNAS for _ in range(MAX_LAYERS)]
            for l in range(MAX_LAYERS):
                for a in range(MAX_ANTENNAS):
                    if not enabled(l, a):
                        continue
                    if type2:
                        e, o = f[l][a][2 * prb], f[l][a][2 * prb + 1]
                        h[l][a] = (sat(rnd(e[0] + o[0], 1), 16), sat(rnd(e[1] + o[1], 1), 16))
                    else:
                        h[l][a] = f[l][a][3 * prb + 1]
            last = prb == n - 1
            chan_out.append({'prb': prb, 'position': pos, 'last': int(last),
                             'last_of_est': int(last and pos == positions - 1), 'h': h,
                             'slope': slope})

        # residual REs of every symbol of the position, in stream order
        chosen = [(i, key) for i, key in enumerate(order) if cdm_group(type2, key[1]) < job['cdm']]
        symbol = 2 + 3 * pos
        for idx, (place_index, (second, k)) in enumerate(chosen):
            time = pos * span + place_index
            final = idx == len(chosen) - 1
            group = cdm_group(type2, k)
            pilot = []
            for l in range(MAX_LAYERS):
                present = layer_on[l] and job['lambda'][l] == group
                pilot.append((int(present), rng.randrange(2), rng.randrange(2)))
            item = {
                'position': pos, 'second': second, 'last': int(final),
                'last_of_pass': int(final and pos == positions - 1),
                'sc': 12 * job['prb_start'] + k, 'symbol': symbol + second, 'time': time,
                'y': [(rng.randint(-32768, 32767), rng.randint(-32768, 32767))
                      for _ in range(MAX_ANTENNAS)],
                'pilot': pilot,
                'seq': (rng.randint(-32768, 32767), rng.randint(-32768, 32767)),
            }
            resid_items.append(item)
            m = k // spacing
            h = [[(0, 0)] * MAX_ANTENNAS for _ in range(MAX_LAYERS)]
            for l in range(MAX_LAYERS):
                if not pilot[l][0]:
                    continue
                phase = (((slope[l] * k) & MASK24) + (1 << 7)) & MASK24
                r = rot(phase >> 8)
                for a in range(MAX_ANTENNAS):
                    if enabled(l, a):
                        h[l][a] = cmul(f[l][a][m], r, 16, 15)
            resid_out.append(dict(item, h=h))
    # earliest departure of every residual from an ideal unit with no filter
    # latency, which waits only for the LS transfer that completes its column
    # and sends one estimate per cycle
    ideal = 0
    for t in resid_items:
        m = (t['sc'] - 12 * job['prb_start']) // spacing
        ready = max(t['time'], ls_time(t['position'], min(m + 3, count - 1)))
        ideal = max(ideal + 1, ready)
    job['ideal'] = ideal

    # each stream may run ahead of the other by the two entries of a ckd_ls skid
    pass1 = positions * count
    resid_times = [t['time'] for t in resid_items]
    ls2_times = [t['time'] for t in ls_items[pass1:]]
    for t in ls_items[:pass1]:
        t['need'] = 0
    for t in ls_items[pass1:]:
        t['need'] = max(0, bisect.bisect_left(resid_times, t['time']) - SKID)
    for t in resid_items:
        t['need'] = pass1 + max(0, bisect.bisect_left(ls2_times, t['time']) - SKID)
    return ls_items, resid_items, slope, chan_out, resid_out


def cplx_hex(z):
    return '%08x' % (((z[1] & 0xFFFF) << 16) | (z[0] & 0xFFFF))


def pilot_hex(pilot):
    bits = 0
    for lay, (present, ni, nq) in enumerate(pilot):
        bits |= ((present << 2) | (ni << 1) | nq) << (3 * lay)
    return '%03x' % bits


def lanes_hex(h):
    return ' '.join(cplx_hex(h[l][a]) for l in range(MAX_LAYERS) for a in range(MAX_ANTENNAS))


def slope_hex(slope):
    return ' '.join('%06x' % (s & MASK24) for s in slope)


def resid_fields(t):
    return '%d %d %d %d %d %d %s %s %s' % (
        t['position'], t['second'], t['last'], t['last_of_pass'], t['sc'], t['symbol'],
        ' '.join(cplx_hex(y) for y in t['y']), pilot_hex(t['pilot']), cplx_hex(t['seq']))


def generate(seed, jobs, stim_path, expect_path):
    rng = random.Random(seed)
    big = rng.choice([i for i in range(DIRECTED, jobs) if i % 4 != 2])
    with open(stim_path, 'w') as stim, open(expect_path, 'w') as expect:
        for index in range(jobs):
            if index < DIRECTED:
                job = directed_job(rng, index)
            else:
                job = make_job(rng, index, index == big)
            ls_items, resid_items, slope, chan_out, resid_out = build(job, rng)
            # every fourth job is stopped in mid-stream by a flush or a reset
            # and expects nothing; stop 3 is a flush while the slope angle is formed
            if index % 4 == 2:
                job['stop'] = 1 if index % 8 == 2 else 2
                job['stop_after'] = rng.randint(1, len(ls_items) - 1)
                if index % 16 == 10:
                    job['stop'] = 3
            # the frequency offset of each layer's CDM group
            delta = [(2 if job['type2'] else 1) * g for g in job['lambda']]
            stim.write('J %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n' % (
                index, job['type2'], job['double'], job['cdm'], job['prb_start'],
                job['prb_count'], job['positions'], job['layer_mask'], job['antennas'],
                len(ls_items), len(resid_items), len(chan_out), job['stop'], job['stop_after'],
                job['full_rate'], job['ideal'], *delta))
            stim.write('K %s\n' % ' '.join('%04x' % (c & 0xFFFF) for row in job['coef']
                                           for c in row))
            for t in ls_items:
                stim.write('L %d %d %d %d %d %d %d %d %d %s\n' % (
                    t['pass'], t['position'], t['index'], t['prb'], t['first'], t['last'],
                    t['last_of_pass'], t['time'], t['need'], lanes_hex(t['h'])))
            for t in resid_items:
                stim.write('R %d %d %s\n' % (t['time'], t['need'], resid_fields(t)))
            if job['stop']:
                continue
            expect.write('S %d %s\n' % (index, slope_hex(slope)))
            for t in chan_out:
                expect.write('C %d %d %d %d %d %s %s\n' % (
                    index, t['prb'], t['position'], t['last'], t['last_of_est'],
                    lanes_hex(t['h']), slope_hex(t['slope'])))
            for t in resid_out:
                expect.write('E %d %s %s\n' % (index, resid_fields(t), lanes_hex(t['h'])))
        stim.write('Z\n')


def check(stim_path, expect_path, got_path):
    stopped = set()
    with open(stim_path) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == 'J' and int(parts[13]) != 0:
                stopped.add(int(parts[1]))

    def load(path):
        streams = {'S': [], 'C': [], 'E': []}
        with open(path) as f:
            for line in f:
                parts = line.split()
                if not parts:
                    continue
                if parts[0] not in streams:
                    raise SystemExit('unparsed line in %s: %s' % (path, line.strip()))
                if int(parts[1]) not in stopped:
                    streams[parts[0]].append(' '.join(parts))
        return streams

    expect = load(expect_path)
    got = load(got_path)
    errors = 0
    for stream, name in (('S', 'slope'), ('C', 'channel'), ('E', 'residual estimate')):
        exp_lines, got_lines = expect[stream], got[stream]
        for i, (e, g) in enumerate(zip(exp_lines, got_lines)):
            if e != g:
                errors += 1
                if errors <= 10:
                    print('%s transfer %d differs\n  expected %s\n  got      %s' % (name, i, e, g))
        if len(exp_lines) != len(got_lines) or not exp_lines:
            errors += 1
            print('%s: expected %d transfers, got %d' % (name, len(exp_lines), len(got_lines)))
        print('%s: %d transfers compared' % (name, min(len(exp_lines), len(got_lines))))
    if errors:
        print('FAIL: %d mismatches' % errors)
        return 1
    print('PASS')
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='command', required=True)
    gen = sub.add_parser('gen')
    gen.add_argument('--seed', type=int, required=True)
    gen.add_argument('--jobs', type=int, default=16)
    gen.add_argument('--stim', required=True)
    gen.add_argument('--expect', required=True)
    chk = sub.add_parser('check')
    chk.add_argument('--stim', required=True)
    chk.add_argument('--expect', required=True)
    chk.add_argument('--got', required=True)
    args = parser.parse_args()
    if args.command == 'gen':
        generate(args.seed, args.jobs, args.stim, args.expect)
        return 0
    return check(args.stim, args.expect, args.got)


if __name__ == '__main__':
    sys.exit(main())
