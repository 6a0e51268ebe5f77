#!/usr/bin/env python3
"""Stimulus and expected output of the ckd_tdec unit bench, from the model's transform decoder."""

import argparse
import math
import pathlib
import random
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import tdec  # noqa: E402


def idft(prbs, samples):
    """samples: list of (i, q) Q3.12 integers in subcarrier order."""
    assert len(samples) == 12 * prbs
    xr = np.array([i for i, _ in samples], dtype=np.int64)
    xi = np.array([q for _, q in samples], dtype=np.int64)
    yr, yi = tdec.idft(xr, xi)
    return [(int(r), int(i)) for r, i in zip(yr, yi)]


def qam_symbol(rng, size, scale=1.0):
    levels = [-15, -13, -11, -9, -7, -5, -3, -1, 1, 3, 5, 7, 9, 11, 13, 15]
    norm = 4096 * scale / math.sqrt(170)
    return [(round(rng.choice(levels) * norm), round(rng.choice(levels) * norm))
            for _ in range(size)]


ERROR_BOUND_DB = -55.0
SIZES = [n for n in range(1, 274) if tdec.factor(n) is not None]


def make_jobs(seed, max_prbs=SIZES[-1]):
    """Each job: prbs, abort point, full rate, valid and ready percent, reset, gap, transfers.

    The abort point is the transfer count after which the job is flushed or, with reset set,
    reset; None runs the job to its end. A gap of 0 starts the next job in the cycle after this
    one ends, with the new size.
    """
    rng = random.Random(seed)
    jobs = []

    def job(prbs, rows, abort=None, full_rate=0, valid=100, ready=100, reset=0, gap=1):
        jobs.append((prbs, abort, full_rate, valid, ready, reset, gap, rows))

    def symbol_transfers(samples, symbol, sinr, last_of_job):
        rows = []
        for index, (i, q) in enumerate(samples):
            last = index == len(samples) - 1
            rows.append((1, int(last), int(last and last_of_job), symbol, sinr, i, q))
        return rows

    def marker(symbol, last_of_symbol, last_of_job):
        return (0, last_of_symbol, last_of_job, symbol, 0, rng.randrange(-99, 99), 0)

    def symbols(prbs, count, markers=True):
        rows = []
        symbol = rng.randrange(0, 3)
        for number in range(count):
            if markers and number and rng.random() < 0.3:
                rows.append(marker(symbol, 1, 0))
                symbol += 1
            sinr = rng.randrange(1 << 24)
            scale = 1.0 if number == 0 else rng.choice((0.25, 1.0, 1.7))
            rows += symbol_transfers(qam_symbol(rng, 12 * prbs, scale), symbol, sinr,
                                     number == count - 1)
            symbol += 1
        return rows

    # every size in random order, most starting in the cycle after the previous job ends
    order = SIZES[:]
    rng.shuffle(order)
    for prbs in order:
        count = rng.choice((1, 2, 3)) if prbs <= 64 else rng.choice((1, 2))
        job(prbs, symbols(prbs, count), valid=rng.choice((50, 80, 100)),
            ready=rng.choice((40, 70, 100)), gap=rng.choice((0, 0, 1)))

    # throughput, full rate in and out. The job before them ends with a gap, because a
    # transfer offered with a new size waits in the input buffer until the plan settles.
    jobs[-1] = jobs[-1][:6] + (1,) + jobs[-1][7:]
    for prbs in (1, 2, 5, 256, 270):
        rows = []
        for symbol in range(3):
            rows += symbol_transfers(qam_symbol(rng, 12 * prbs), symbol, 77, symbol == 2)
        job(prbs, rows, full_rate=1)

    # saturated input, a flat spectrum and full-scale extremes
    rows = symbol_transfers([(32767, 32767)] * 48, 3, 5, False)
    rows += symbol_transfers([(-32768, 32767)] * 48, 4, 5, False)
    rows += symbol_transfers([(rng.choice((-32768, 32767)), rng.choice((-32768, 32767)))
                              for _ in range(48)], 5, 5, True)
    job(4, rows, valid=60, ready=60)

    # a job with no data, and one whose last transfer is a tag-only one
    job(10, [marker(13, 1, 1)])
    rows = symbol_transfers(qam_symbol(rng, 36), 1, 9, False)
    rows.append((0, 0, 0, 2, 0, 5, 5))
    rows.append(marker(2, 1, 0))
    rows += symbol_transfers(qam_symbol(rng, 36), 3, 9, False)
    rows.append(marker(4, 1, 1))
    job(3, rows, valid=70, ready=70)

    # flush inside a symbol, then reset in mid-traffic, each followed by a clean run of the
    # same job that starts in the first cycle after the flush or reset
    aborted = [1, 270] + rng.sample(SIZES[1:-1], 6)
    for number, prbs in enumerate(aborted):
        rows = symbols(prbs, 2, markers=False)
        size = 12 * prbs
        while True:
            point = rng.randrange(1, len(rows))
            if point % size:
                break
        valid, ready = rng.choice((60, 90, 100)), rng.choice((30, 60, 100))
        reset = int(number % 3 == 2)
        job(prbs, rows, abort=point, valid=valid, ready=ready, reset=reset, gap=0)
        job(prbs, rows, valid=valid, ready=ready)

    # A build for fewer prbs takes the jobs it supports. The job ahead of a full-rate one keeps
    # its gap, for the reason above.
    kept = [entry for entry in jobs if entry[0] <= max_prbs]
    for index in range(len(kept) - 1):
        if kept[index + 1][2] and not kept[index][2]:
            kept[index] = kept[index][:6] + (1,) + kept[index][7:]
    return kept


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


def generate(seed, stim, expect, max_prbs):
    jobs = make_jobs(seed, max_prbs)
    with open(stim, "w") as stim_file, open(expect, "w") as expect_file:
        for index, job in enumerate(jobs):
            prbs, abort_after, full_rate, valid, ready, reset, gap, rows = job
            limit = len(rows) if abort_after is None else abort_after
            stim_file.write(f"job {index} {prbs} {limit} {full_rate} {valid} {ready} {reset} "
                            f"{gap}\n")
            for row in rows:
                stim_file.write("t " + " ".join(str(v) for v in row) + "\n")
            stim_file.write("end\n")
            if abort_after is None:
                for row in expected_rows(index, prbs, rows):
                    expect_file.write(" ".join(str(v) for v in row) + "\n")
                if full_rate:
                    expect_file.write(f"rate {index} {sum(r[0] for r in rows)}\n")


def check(stim, expect, got, max_prbs):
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
    # every size must have run to its end with data
    ran = {prbs for index, prbs, rows in jobs
           if any(h[1] == "1" for h in got_by_job.get(str(index), []))}
    sizes = [prbs for prbs in SIZES if prbs <= max_prbs]
    missing = [prbs for prbs in sizes if prbs not in ran]
    print(f"{len(sizes) - len(missing)} of {len(sizes)} transform sizes ran to their end")
    if missing:
        print(f"FAIL: sizes without a complete job: {missing}")
        failures += 1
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
    gen = sub.add_parser("gen")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--stim", required=True)
    gen.add_argument("--expect", required=True)
    gen.add_argument("--max-prbs", type=int, default=SIZES[-1])
    chk = sub.add_parser("check")
    chk.add_argument("--stim", required=True)
    chk.add_argument("--expect", required=True)
    chk.add_argument("--got", required=True)
    chk.add_argument("--max-prbs", type=int, default=SIZES[-1])
    args = parser.parse_args()
    if args.command == "gen":
        generate(args.seed, args.stim, args.expect, args.max_prbs)
        return 0
    return check(args.stim, args.expect, args.got, args.max_prbs)


if __name__ == "__main__":
    sys.exit(main())
