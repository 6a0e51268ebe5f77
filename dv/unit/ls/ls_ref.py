#!/usr/bin/env python3
"""Stimulus and expected transfers for the ckd_ls bench, from the numerics chapter."""

import argparse
import math
import random
import sys

CHUNK_PRBS = 2
MAX_LAYERS = 4
MAX_ANTENNAS = 4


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


def _quarter(i):
    q, j = i >> 8, i & 255
    return [SINE[j], SINE[256 - j], -SINE[j], -SINE[256 - j]][q]


def rot(phase):
    i = ((phase + 32) >> 6) % 1024
    return _quarter((i + 256) % 1024), _quarter(i)


def cdm_group(type2, k):
    return (k % 6) // 2 if type2 else k % 2


def make_job(rng, index):
    type2 = rng.random() < 0.5
    dfts = (not type2) and rng.random() < 0.2
    double = rng.random() < 0.5
    groups = 3 if type2 else 2
    cdm = 1 if dfts else rng.randint(1, groups)
    layers = 1 if dfts else rng.randint(1, MAX_LAYERS)
    antennas = rng.randint(1, MAX_ANTENNAS)
    # one wide job covers the full subcarrier range
    prb_count = rng.randint(200, 273) if index == 1 else rng.randint(1, 5)
    job = {
        'index': index,
        'type2': int(type2),
        'double': int(double),
        'dfts': int(dfts),
        'cdm': cdm,
        'prb_start': rng.randint(0, 273 - prb_count),
        'prb_count': prb_count,
        'positions': rng.randint(1, 2 if double else 3),
        'layers': layers,
        'antennas': antennas,
        'lambda': [0 if dfts else rng.randrange(cdm) for _ in range(MAX_LAYERS)],
        'slope': [rng.randrange(1 << 24) for _ in range(MAX_LAYERS)],
        'flush_after': 0,
        'stop': 0,
        'full_rate': int(index % 4 == 0),
    }
    return job


def random_sample(rng, style):
    if style == 0:
        return rng.randint(-32768, 32767)
    if style == 1:
        return rng.randint(-600, 600)
    return rng.choice([-32768, 32767, -32767, 0])


def stream_order(job):
    """(symbol offset, k) of every entry of one position, as ckd_dmrs sends them."""
    n = job['prb_count']
    if not job['double']:
        return [(0, k) for k in range(12 * n)]
    order = []
    for chunk in range(0, n, CHUNK_PRBS):
        ks = range(12 * chunk, 12 * min(n, chunk + CHUNK_PRBS))
        order += [(0, k) for k in ks] + [(1, k) for k in ks]
    return order


def build(job, rng):
    """Entries, expected LS transfers and expected residual transfers of one job."""
    n = job['prb_count']
    type2 = job['type2']
    spacing = 6 if type2 else 4
    per_prb = 2 if type2 else 3
    pilots = per_prb * n
    style = rng.randrange(3)
    entries, ls_out, resid_out = [], [], []
    for pss in (1, 2):
        for pos in range(job['positions']):
            symbol = 2 + (4 if job['double'] else 3) * pos
            order = stream_order(job)
            values = {}
            for idx, (second, k) in enumerate(order):
                y = [(random_sample(rng, style), random_sample(rng, style)) for _ in range(MAX_ANTENNAS)]
                pilot = []
                for lay in range(MAX_LAYERS):
                    present = lay < job['layers'] and cdm_group(type2, k) == job['lambda'][lay]
                    pilot.append((int(present), rng.randrange(2), rng.randrange(2)))
                seq = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
                entry = {
                    'pass': pss - 1, 'position': pos, 'second': second, 'k': k,
                    'sc': 12 * job['prb_start'] + k, 'symbol': symbol + second,
                    'last': int(idx == len(order) - 1),
                    'last_of_pass': int(idx == len(order) - 1 and pos == job['positions'] - 1),
                    'y': y, 'pilot': pilot, 'seq': seq,
                }
                entries.append(entry)
                values[(second, k)] = entry

            # LS per RE, ramp removal in pass 2
            v = {}
            for (second, k), entry in values.items():
                for lay in range(job['layers']):
                    if not entry['pilot'][lay][0]:
                        continue
                    if job['dfts']:
                        p = entry['seq']
                    else:
                        _, ni, nq = entry['pilot'][lay]
                        p = ((1 - 2 * ni) << 14, (1 - 2 * nq) << 14)
                    for a in range(job['antennas']):
                        ls = cmul(entry['y'][a], p, 18, 14, conj=True)
                        if pss == 2:
                            phi = (job['slope'][lay] * k) % (1 << 24)
                            pr = (((1 << 7) - phi) % (1 << 24)) >> 8
                            ls = cmul(ls, rot(pr), 18, 15)
                        v[(second, k, lay, a)] = ls

            # despreading, one LS transfer per pilot index
            for m in range(pilots):
                h = [[(0, 0)] * MAX_ANTENNAS for _ in range(MAX_LAYERS)]
                for lay in range(job['layers']):
                    delta = job['lambda'][lay] * (2 if type2 else 1)
                    if type2:
                        ks = [spacing * m + delta, spacing * m + delta + 1]
                    else:
                        ks = [spacing * m + delta, spacing * m + delta + 2]
                    seconds = (0, 1) if job['double'] else (0,)
                    shift = 3 if job['double'] else 2
                    for a in range(job['antennas']):
                        re = sum(v[(s, kk, lay, a)][0] for s in seconds for kk in ks)
                        im = sum(v[(s, kk, lay, a)][1] for s in seconds for kk in ks)
                        h[lay][a] = (sat(rnd(re, shift), 16), sat(rnd(im, shift), 16))
                ls_out.append({
                    'pass': pss - 1, 'position': pos, 'index': m, 'prb': m // per_prb,
                    'first': int(m == 0), 'last': int(m == pilots - 1),
                    'last_of_pass': int(m == pilots - 1 and pos == job['positions'] - 1),
                    'h': h,
                })

            # residual REs of pass 2 in stream order
            if pss == 2:
                chosen = [values[key] for key in order if cdm_group(type2, key[1]) < job['cdm']]
                for idx, entry in enumerate(chosen):
                    final = idx == len(chosen) - 1
                    resid_out.append(dict(entry, last=int(final),
                                          last_of_pass=int(final and pos == job['positions'] - 1)))
    return entries, ls_out, resid_out


def cplx_hex(z):
    return '%08x' % (((z[1] & 0xFFFF) << 16) | (z[0] & 0xFFFF))


def pilot_hex(pilot):
    bits = 0
    for lay, (present, ni, nq) in enumerate(pilot):
        bits |= ((present << 2) | (ni << 1) | nq) << (3 * lay)
    return '%03x' % bits


def ls_line(job, t):
    lanes = ' '.join(cplx_hex(t['h'][lay][a]) for lay in range(MAX_LAYERS) for a in range(MAX_ANTENNAS))
    return 'L %d %d %d %d %d %d %d %d %s' % (job, t['pass'], t['position'], t['index'], t['prb'],
                                            t['first'], t['last'], t['last_of_pass'], lanes)


def resid_line(job, t):
    ys = ' '.join(cplx_hex(y) for y in t['y'])
    return 'R %d %d %d %d %d %d %d %s %s %s' % (job, t['position'], t['second'], t['last'],
                                               t['last_of_pass'], t['sc'], t['symbol'], ys,
                                               pilot_hex(t['pilot']), cplx_hex(t['seq']))


def generate(seed, jobs, stim_path, expect_path):
    rng = random.Random(seed)
    with open(stim_path, 'w') as stim, open(expect_path, 'w') as expect:
        for index in range(jobs):
            job = make_job(rng, index)
            entries, ls_out, resid_out = build(job, rng)
            # every fourth job is stopped in mid-stream by a flush or a reset and
            # expects nothing
            if index % 4 == 2:
                job['flush_after'] = rng.randint(1, len(entries) - 1)
                job['stop'] = 1 if index % 8 == 2 else 2
                ls_out, resid_out = [], []
            layer_enable = (1 << job['layers']) - 1
            antenna_enable = (1 << job['antennas']) - 1
            stim.write('J %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n' % (
                index, job['type2'], job['double'], job['dfts'], job['cdm'], job['prb_start'],
                job['prb_count'], job['positions'], layer_enable, antenna_enable, len(entries),
                len(ls_out), len(resid_out), job['flush_after'], job['stop'], job['full_rate']))
            stim.write('S %s\n' % ' '.join('%06x' % s for s in job['slope']))
            stim.write('G %s\n' % ' '.join('%d' % g for g in job['lambda']))
            for e in entries:
                stim.write('E %d %d %d %d %d %d %d %s %s %s\n' % (
                    e['pass'], e['position'], e['second'], e['last'], e['last_of_pass'], e['sc'],
                    e['symbol'], ' '.join(cplx_hex(y) for y in e['y']), pilot_hex(e['pilot']),
                    cplx_hex(e['seq'])))
            for t in ls_out:
                expect.write(ls_line(index, t) + '\n')
            for t in resid_out:
                expect.write(resid_line(index, t) + '\n')
        stim.write('Z\n')


def check(stim_path, expect_path, got_path):
    flushed = set()
    with open(stim_path) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == 'J' and int(parts[14]) != 0:
                flushed.add(int(parts[1]))

    def load(path):
        streams = {'L': [], 'R': []}
        with open(path) as f:
            for line in f:
                parts = line.split()
                if parts and parts[0] in streams:
                    if int(parts[1]) not in flushed:
                        streams[parts[0]].append(line.strip())
                elif parts:
                    raise SystemExit('unparsed line in %s: %s' % (path, line.strip()))
        return streams

    expect = load(expect_path)
    got = load(got_path)
    errors = 0
    for stream, name in (('L', 'LS'), ('R', 'residual')):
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
    gen.add_argument('--jobs', type=int, default=24)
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
