#!/usr/bin/env python3
"""Bit-exact reference of the ckd_tdec IDFT, written from the numerics chapter."""

import argparse
import math
import random
import sys

import numpy as np

WIDTH = 18
PHASE_BITS = 32
INDEX_BITS = 12
TABLE_SCALE = 1 << 16
K3 = round(TABLE_SCALE * math.sqrt(3) / 2)
C1 = round(TABLE_SCALE * math.cos(2 * math.pi / 5))
C2 = round(TABLE_SCALE * math.cos(4 * math.pi / 5))
S1 = round(TABLE_SCALE * math.sin(2 * math.pi / 5))
S2 = round(TABLE_SCALE * math.sin(4 * math.pi / 5))
SINE = [round(TABLE_SCALE * math.sin(math.pi * k / 2048)) for k in range(1025)]
VARIABLE_SLOTS = [4, 4, 4, 4, 2, 3, 3, 3, 3, 3, 5, 5, 5]


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def sat(x, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, x))


def smooth(n):
    for p in (2, 3, 5):
        while n % p == 0:
            n //= p
    return n == 1


def factors(prbs):
    counts = {}
    for p in (2, 3, 5):
        counts[p] = 0
        while prbs % p == 0:
            prbs //= p
            counts[p] += 1
    return counts[2], counts[3], counts[5]


def plan(prbs):
    """Active stages in order as (radix, length, stride)."""
    a, b, c = factors(prbs)
    need = {4: a // 2, 2: a % 2, 3: b, 5: c}
    used = {4: 0, 2: 0, 3: 0, 5: 0}
    radices = [4]
    for radix in VARIABLE_SLOTS:
        if used[radix] < need[radix]:
            used[radix] += 1
            radices.append(radix)
    radices.append(3)
    size = 12 * prbs
    stages = []
    stride = 1
    for radix in radices:
        length = size // (stride * radix)
        stages.append((radix, length, stride))
        stride *= radix
    return stages


def step(prbs):
    return round(2**PHASE_BITS / (12 * prbs))


def gain(prbs):
    stages = plan(prbs)
    return round(2**15 * 2 ** len(stages) / math.sqrt(12 * prbs))


def csat(re, im, shift):
    return (sat(rnd(re, shift), WIDTH), sat(rnd(im, shift), WIDTH))


def butterfly(radix, x):
    if radix == 2:
        (ar, ai), (br, bi) = x
        return [csat(ar + br, ai + bi, 1), csat(ar - br, ai - bi, 1)]
    if radix == 4:
        (x0r, x0i), (x1r, x1i), (x2r, x2i), (x3r, x3i) = x
        ar, ai = x0r + x2r, x0i + x2i
        br, bi = x0r - x2r, x0i - x2i
        cr, ci = x1r + x3r, x1i + x3i
        dr, di = x1r - x3r, x1i - x3i
        return [csat(ar + cr, ai + ci, 1), csat(br - di, bi + dr, 1),
                csat(ar - cr, ai - ci, 1), csat(br + di, bi - dr, 1)]
    if radix == 3:
        (x0r, x0i), (x1r, x1i), (x2r, x2i) = x
        sr, si = x1r + x2r, x1i + x2i
        dr, di = x1r - x2r, x1i - x2i
        tr = (x0r << 16) - (sr << 15)
        ti = (x0i << 16) - (si << 15)
        ur, ui = dr * K3, di * K3
        return [csat(x0r + sr, x0i + si, 1), csat(tr - ui, ti + ur, 17),
                csat(tr + ui, ti - ur, 17)]
    (x0r, x0i), (x1r, x1i), (x2r, x2i), (x3r, x3i), (x4r, x4i) = x
    a1r, a1i = x1r + x4r, x1i + x4i
    a2r, a2i = x2r + x3r, x2i + x3i
    b1r, b1i = x1r - x4r, x1i - x4i
    b2r, b2i = x2r - x3r, x2i - x3i
    r1r = (x0r << 16) + C1 * a1r + C2 * a2r
    r1i = (x0i << 16) + C1 * a1i + C2 * a2i
    r2r = (x0r << 16) + C2 * a1r + C1 * a2r
    r2i = (x0i << 16) + C2 * a1i + C1 * a2i
    i1r, i1i = S1 * b1r + S2 * b2r, S1 * b1i + S2 * b2i
    i2r, i2i = S2 * b1r - S1 * b2r, S2 * b1i - S1 * b2i
    return [csat(x0r + a1r + a2r, x0i + a1i + a2i, 1),
            csat(r1r - i1i, r1i + i1r, 17), csat(r2r - i2i, r2i + i2r, 17),
            csat(r2r + i2i, r2i - i2r, 17), csat(r1r + i1i, r1i - i1r, 17)]


def table(index):
    quadrant, k = index >> 10, index & 1023
    value = SINE[k] if quadrant in (0, 2) else SINE[1024 - k]
    return value if quadrant < 2 else -value


def twiddle(theta):
    index = ((theta + (1 << 19)) >> 20) & 4095
    return table((index + 1024) & 4095), table(index)


def rotate(y, w):
    (yr, yi), (wc, ws) = y, w
    return csat(yr * wc - yi * ws, yr * ws + yi * wc, 16)


def idft(prbs, samples):
    """samples: list of (i, q) Q3.12 integers in subcarrier order."""
    size = 12 * prbs
    assert len(samples) == size
    data = [(2 * i, 2 * q) for i, q in samples]
    u = step(prbs)
    stages = plan(prbs)
    for radix, length, stride in stages:
        v = (stride * u) % 2**PHASE_BITS
        span = radix * length
        rotations = [[twiddle((m * j * v) % 2**PHASE_BITS) for j in range(length)]
                     for m in range(radix)]
        for base in range(0, size, span):
            for j in range(length):
                x = [data[base + k * length + j] for k in range(radix)]
                y = butterfly(radix, x)
                for m in range(radix):
                    data[base + m * length + j] = rotate(y[m], rotations[m][j])
    g = gain(prbs)
    out = [None] * size
    for t in range(size):
        rest, n = t, 0
        for radix, length, stride in stages:
            digit, rest = divmod(rest, length)
            n += digit * stride
        yr, yi = data[t]
        out[n] = (sat(rnd(yr * g, 16), 16), sat(rnd(yi * g, 16), 16))
    return out


def error_db(prbs, samples, out):
    x = np.array([complex(i, q) for i, q in samples]) / 4096
    ref = np.fft.ifft(x) * math.sqrt(len(x))
    got = np.array([complex(i, q) for i, q in out]) / 4096
    return 10 * math.log10(np.mean(np.abs(got - ref) ** 2) / 1.0 + 1e-30)


def qam_symbol(rng, size, scale=1.0):
    levels = [-15, -13, -11, -9, -7, -5, -3, -1, 1, 3, 5, 7, 9, 11, 13, 15]
    norm = 4096 * scale / math.sqrt(170)
    return [(round(rng.choice(levels) * norm), round(rng.choice(levels) * norm))
            for _ in range(size)]


ERROR_BOUND_DB = -55.0
SMOOTH = [n for n in range(1, 274) if smooth(n)]


def make_jobs(seed):
    """Each job: prbs, abort_after, full_rate, valid and ready percent, transfers."""
    rng = random.Random(seed)
    jobs = []

    def symbol_transfers(samples, symbol, sinr, last_of_job):
        rows = []
        for index, (i, q) in enumerate(samples):
            last = index == len(samples) - 1
            rows.append((1, int(last), int(last and last_of_job), symbol, sinr, i, q))
        return rows

    def marker(symbol, last_of_symbol, last_of_job):
        return (0, last_of_symbol, last_of_job, symbol, 0, rng.randrange(-99, 99), 0)

    for prbs in SMOOTH:
        count = 1 if prbs % 5 else rng.choice((2, 3))
        rows = []
        symbol = rng.randrange(0, 3)
        for number in range(count):
            if number and rng.random() < 0.5:
                rows.append(marker(symbol, 1, 0))
                symbol += 1
            sinr = rng.randrange(1 << 24)
            scale = 1.0 if number == 0 else rng.choice((0.25, 1.0, 1.7))
            rows += symbol_transfers(qam_symbol(rng, 12 * prbs, scale), symbol, sinr,
                                     number == count - 1)
            symbol += 1
        jobs.append((prbs, None, 0, rng.choice((50, 80, 100)), rng.choice((40, 70, 100)), rows))

    # throughput, full rate in and out
    for prbs in (1, 2, 5, 270):
        rows = []
        for symbol in range(4):
            rows += symbol_transfers(qam_symbol(rng, 12 * prbs), symbol, 77, symbol == 3)
        jobs.append((prbs, None, 1, 100, 100, rows))

    # saturated input, a flat spectrum and full-scale extremes
    rows = symbol_transfers([(32767, 32767)] * 48, 3, 5, False)
    rows += symbol_transfers([(-32768, 32767)] * 48, 4, 5, False)
    rows += symbol_transfers([(rng.choice((-32768, 32767)), rng.choice((-32768, 32767)))
                              for _ in range(48)], 5, 5, True)
    jobs.append((4, None, 0, 60, 60, rows))

    # a job with no data, and one whose last transfer is a tag-only one
    jobs.append((10, None, 0, 100, 100, [marker(13, 1, 1)]))
    rows = symbol_transfers(qam_symbol(rng, 36), 1, 9, False)
    rows.append((0, 0, 0, 2, 0, 5, 5))
    rows.append(marker(2, 1, 0))
    rows += symbol_transfers(qam_symbol(rng, 36), 3, 9, False)
    rows.append(marker(4, 1, 1))
    jobs.append((3, None, 0, 70, 70, rows))

    # a job flushed in flight, then the same size again
    rows = []
    for symbol in range(3):
        rows += symbol_transfers(qam_symbol(rng, 180), symbol, 1, symbol == 2)
    jobs.append((15, 250, 0, 90, 90, rows))
    jobs.append((15, None, 0, 90, 90, rows))
    # the same with a reset in mid-traffic
    jobs.append((15, 400, 0, 90, 90, rows, 1))
    jobs.append((15, None, 0, 90, 90, rows))
    return jobs


def expected_rows(job_index, prbs, rows):
    out = []
    samples = []
    for data, last_of_symbol, last_of_job, symbol, sinr, i, q in rows:
        if data:
            samples.append((i, q))
            if last_of_symbol:
                result = idft(prbs, samples)
                for index, (ri, rq) in enumerate(result):
                    last = index == len(result) - 1
                    out.append((job_index, 1, int(last), int(last and last_of_job), symbol, sinr,
                                ri, rq))
                samples = []
        elif last_of_symbol or last_of_job:
            out.append((job_index, 0, last_of_symbol, last_of_job, symbol, 0, 0, 0))
    return out


def generate(seed, stim, expect):
    jobs = make_jobs(seed)
    with open(stim, "w") as stim_file, open(expect, "w") as expect_file:
        for index, job in enumerate(jobs):
            prbs, abort_after, full_rate, valid, ready, rows = job[:6]
            reset = job[6] if len(job) > 6 else 0
            limit = len(rows) if abort_after is None else abort_after
            stim_file.write(f"job {index} {prbs} {limit} {full_rate} {valid} {ready} {reset}\n")
            for row in rows:
                stim_file.write("t " + " ".join(str(v) for v in row) + "\n")
            stim_file.write("end\n")
            if abort_after is None:
                for row in expected_rows(index, prbs, rows):
                    expect_file.write(" ".join(str(v) for v in row) + "\n")
                if full_rate:
                    expect_file.write(f"rate {index} {sum(r[0] for r in rows)}\n")


def check(stim, expect, got):
    failures = 0
    want = [line.split() for line in open(expect) if line.strip()]
    have = [line.split() for line in open(got) if line.strip()]
    want_rows = [w for w in want if w[0] != "rate"]
    have_rows = [h for h in have if h[0] != "rate"]
    if len(want_rows) != len(have_rows):
        print(f"FAIL: {len(have_rows)} output transfers, expected {len(want_rows)}")
        failures += 1
    for number, (w, h) in enumerate(zip(want_rows, have_rows)):
        if w != h:
            print(f"FAIL: transfer {number}: got {' '.join(h)}, expected {' '.join(w)}")
            failures += 1
            if failures > 10:
                break
    rates = {h[1]: h for h in have if h[0] == "rate"}
    for w in want:
        if w[0] != "rate":
            continue
        h = rates.get(w[1])
        if h is None:
            print(f"FAIL: no throughput measurement for job {w[1]}")
            failures += 1
            continue
        samples, out_span, sent, in_span = (int(v) for v in h[2:6])
        print(f"job {w[1]}: {samples} samples out in {out_span} cycles, "
              f"{sent} in over {in_span} cycles")
        if samples != int(w[2]) or out_span != samples or in_span != sent:
            print(f"FAIL: job {w[1]} does not sustain one sample per cycle")
            failures += 1
    # accuracy against a float IDFT, unit-power symbols only
    worst = -1e9
    jobs = make_jobs_from_stim(stim)
    got_by_job = {}
    for h in have_rows:
        got_by_job.setdefault(h[0], []).append(h)
    for index, prbs, rows in jobs:
        samples = [(r[5], r[6]) for r in rows if r[0] == 1]
        outs = [(int(h[6]), int(h[7])) for h in got_by_job.get(str(index), []) if h[1] == "1"]
        size = 12 * prbs
        for start in range(0, min(len(samples), len(outs)) - size + 1, size):
            block = samples[start:start + size]
            power = np.mean([abs(complex(i, q)) ** 2 for i, q in block]) / 4096**2
            if not 0.5 < power < 2.0:
                continue
            x = np.array([complex(i, q) for i, q in block]) / 4096
            y = np.array([complex(i, q) for i, q in outs[start:start + size]]) / 4096
            ref = np.fft.ifft(x) * math.sqrt(size)
            err = 10 * math.log10(np.mean(np.abs(y - ref) ** 2) + 1e-30)
            worst = max(worst, err)
            if err > ERROR_BOUND_DB:
                print(f"FAIL: job {index} N={prbs} error {err:.1f} dB above {ERROR_BOUND_DB} dB")
                failures += 1
    print(f"worst error against numpy.fft: {worst:.1f} dB (bound {ERROR_BOUND_DB} dB)")
    if worst == -1e9:
        print("FAIL: no symbol was checked against numpy.fft")
        failures += 1
    print("PASS" if failures == 0 else "FAIL")
    return 0 if failures == 0 else 1


def make_jobs_from_stim(stim):
    jobs = []
    current = None
    for line in open(stim):
        parts = line.split()
        if parts[0] == "job":
            current = (int(parts[1]), int(parts[2]), int(parts[3]), [])
        elif parts[0] == "t":
            current[3].append(tuple(int(v) for v in parts[1:]))
        elif parts[0] == "end":
            index, prbs, limit, rows = current
            if limit >= len(rows):
                jobs.append((index, prbs, rows))
    return jobs


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sweep = sub.add_parser("error")
    sweep.add_argument("--seed", type=int, default=1)
    gen = sub.add_parser("gen")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--stim", required=True)
    gen.add_argument("--expect", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--stim", required=True)
    chk.add_argument("--expect", required=True)
    chk.add_argument("--got", required=True)
    args = parser.parse_args()
    if args.command == "gen":
        generate(args.seed, args.stim, args.expect)
        return 0
    if args.command == "check":
        return check(args.stim, args.expect, args.got)
    rng = random.Random(args.seed)
    worst = -1e9
    for prbs in SMOOTH:
        samples = qam_symbol(rng, 12 * prbs)
        err = error_db(prbs, samples, idft(prbs, samples))
        worst = max(worst, err)
        print(prbs, [s[0] for s in plan(prbs)], f"{err:.1f}")
    print("worst", worst)
    return 0


if __name__ == "__main__":
    sys.exit(main())
