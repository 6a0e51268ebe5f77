#!/usr/bin/env python3
"""Stimulus, fixed-point reference and checks for the ckd_wgt unit bench."""

import argparse
import math
import random
import sys

import numpy as np

LAYERS = 4
ANTENNAS = 4
BETA_MAX = (1 << 24) - 1

# off-diagonal covariance order of the covariance response
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]

# double-precision tolerances: half of the 0.5 dB sinr budget of the
# detection accuracy requirement is allowed to the weight solve, and beta gets
# the matching absolute bound. An is held in integer LSBs and the factor and
# the substitutions perturb it by up to a few hundred LSBs, so the relative
# error of W is bounded by W_REL_TOL + W_AN_ERROR / lambda_min(An). The bounds
# apply to cases whose An has no eigenvalue below AN_MIN_EIGENVALUE, because X
# saturates at 40 bits below about 2^2, and sinr is compared inside its format
# (1/256 resolution, ceiling 2^16).
W_REL_TOL = 2.0 ** -10
W_AN_ERROR = 2.0 ** 10
BETA_ABS_TOL = 2.0 ** -12
SINR_DB_TOL = 0.25
SINR_MAX = 65535.996
SINR_MIN_DB = -10.0
AN_MIN_EIGENVALUE = 2.0 ** 6


# operators
def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def shr(x, s):
    return rnd(x, s) if s >= 0 else x << -s


def sat(x, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, x))


def usat(x, n):
    return max(0, min((1 << n) - 1, x))


def bitlen(v):
    return int(v).bit_length()


def norm16(v):
    b = bitlen(v)
    m = v >> (b - 16) if b > 16 else v << (16 - b)
    return m, b


def mag(re, im):
    return abs(re) | abs(im)


def recip(x):
    assert x >> 15 == 1
    if x == 1 << 15:
        return 1 << 16
    s = (x >> 9) & 63
    r0 = int(math.floor(2 ** 16 / (1 + (s + 0.5) / 64) + 0.5))
    p = x * r0
    d = ((1 << 32) - p + (1 << 15)) >> 16
    return usat((r0 * d + (1 << 14)) >> 15, 16)


def cmulc_exact(a, b):
    ar, ai = a
    br, bi = b
    return ar * br + ai * bi, ai * br - ar * bi


def bias_terms(beta):
    om = (1 << 24) - beta
    mo, bo = norm16(om)
    sinr = usat(shr(beta * recip(mo), 7 + bo), 24)
    if beta == 0:
        return sinr, 0, 1
    mb, bb = norm16(beta)
    return sinr, usat(recip(mb), 16), bb


def segment_mean(betas):
    mn, bn = norm16(len(betas))
    return min(rnd(sum(betas) * recip(mn), 15 + bn), BETA_MAX)


# one solve of the numerics chapter, H already scaled by g
def solve(h, r, antenna_enable, layer_enable):
    act = [(antenna_enable >> a) & 1 for a in range(ANTENNAS)]
    lay = [(layer_enable >> l) & 1 for l in range(LAYERS)]
    hh = [[h[a][l] if act[a] and lay[l] else (0, 0) for l in range(LAYERS)]
          for a in range(ANTENNAS)]

    def a_entry(a, b):
        re = im = 0
        for l in range(LAYERS):
            pr, pi = cmulc_exact(hh[a][l], hh[b][l])
            re += pr
            im += pi
        if act[a] and act[b]:
            rr, ri = r[a][b] if a <= b else (r[b][a][0], -r[b][a][1])
            re += 64 * rr
            im += 64 * ri
        return re, im

    amat = {(i, j): a_entry(i, j) for i in range(ANTENNAS) for j in range(i + 1)}
    largest = max(amat[a, a][0] for a in range(ANTENNAS))
    t = (bitlen(largest) - 29) // 2
    s = {}
    for (i, j), (re, im) in amat.items():
        s[i, j] = (sat(shr(re, 2 * t), 32), 0 if i == j else sat(shr(im, 2 * t), 32))

    y = [0] * ANTENNAS
    b = [0] * ANTENNAS
    f = [7] * ANTENNAS
    lq = {}
    for k in range(ANTENNAS):
        d = s[k, k][0]
        if d <= 0:
            for i in range(k + 1, ANTENNAS):
                lq[i, k] = (0, 0)
            continue
        b[k] = bitlen(d)
        dn = d << (31 - b[k])
        yy = usat(recip(dn >> 15), 16)
        e = (1 << 46) - dn * yy
        y[k] = usat(yy * (1 << 16) + rnd(yy * e, 30), 32)
        sk = 24 + (b[k] + 1) // 2
        f[k] = 7 + b[k] // 2
        for i in range(k + 1, ANTENNAS):
            lq[i, k] = (sat(rnd(s[i, k][0] * y[k], sk), 24), sat(rnd(s[i, k][1] * y[k], sk), 24))
        for i in range(k + 1, ANTENNAS):
            for j in range(k + 1, i + 1):
                pr, pi = cmulc_exact(lq[i, k], s[j, k])
                if i == j:
                    s[i, i] = (sat(s[i, i][0] - rnd(pr, f[k]), 32), 0)
                else:
                    s[i, j] = (sat(s[i, j][0] - rnd(pr, f[k]), 32),
                               sat(s[i, j][1] - rnd(pi, f[k]), 32))

    out = []
    for l in range(LAYERS):
        if not lay[l]:
            out.append(None)
            continue
        zq = []
        for i in range(ANTENNAS):
            re = hh[i][l][0] << (8 - t)
            im = hh[i][l][1] << (8 - t)
            for k in range(i):
                lr, li = lq[i, k]
                zr, zi = zq[k]
                re -= rnd(lr * zr - li * zi, f[k])
                im -= rnd(lr * zi + li * zr, f[k])
            zq.append((sat(re, 26), sat(im, 26)))
        xq = [None] * ANTENNAS
        for i in range(ANTENNAS - 1, -1, -1):
            re = shr(zq[i][0] * y[i], b[i] - 1)
            im = shr(zq[i][1] * y[i], b[i] - 1)
            for k in range(i + 1, ANTENNAS):
                pr, pi = cmulc_exact(xq[k], lq[k, i])
                re -= rnd(pr, f[i])
                im -= rnd(pi, f[i])
            xq[i] = (sat(re, 40), sat(im, 40))
        beta = 0
        for i in range(ANTENNAS):
            power = zq[i][0] ** 2 + zq[i][1] ** 2
            beta += rnd(shr(power, b[i] - 7) * y[i], 30)
        beta = min(beta, BETA_MAX)
        magnitude = 0
        for i in range(ANTENNAS):
            magnitude |= mag(*xq[i])
        sh = max(0, bitlen(magnitude) - 15)
        w = [(sat(shr(xq[a][0], sh), 16), sat(-shr(xq[a][1], sh), 16)) for a in range(ANTENNAS)]
        sinr, ib, bb = bias_terms(beta)
        out.append({"w": w, "e": 40 + t - sh, "beta": beta, "sinr": sinr, "ib": ib, "bb": bb})
    return out


# double-precision solve of the same algorithm
def solve_float(h, r, antenna_enable, layer_enable):
    act = [a for a in range(ANTENNAS) if (antenna_enable >> a) & 1]
    lay = [l for l in range(LAYERS) if (layer_enable >> l) & 1]
    hm = np.array([[complex(*h[a][l]) for l in lay] for a in act])
    rm = np.zeros((len(act), len(act)), dtype=complex)
    for i, a in enumerate(act):
        for j, bb in enumerate(act):
            if a <= bb:
                rm[i, j] = complex(*r[a][bb])
            else:
                rm[i, j] = complex(r[bb][a][0], -r[bb][a][1])
    amat = hm @ hm.conj().T + 64 * rm
    x = np.linalg.solve(amat, hm)
    beta = np.real(np.einsum("al,al->l", hm.conj(), x))
    largest = int(max(np.real(np.diag(amat))))
    t = (bitlen(largest) - 29) // 2
    return act, lay, x.conj().T, beta, np.linalg.eigvalsh(amat).min() * 2.0 ** (-2 * t)


# stimulus
def hermitian_cov(rng, na, power, interferers):
    m = np.eye(na) * power
    for _ in range(interferers):
        v = (rng.standard_normal(na) + 1j * rng.standard_normal(na)) / math.sqrt(2)
        m = m + power * 10 ** rng.uniform(0, 2) * np.outer(v, v.conj())
    return m


def random_case(rng, kind, na, nl, g):
    """Returns Hp[l][a] and R[a][b] (a <= b) as integers."""
    hp = [[(0, 0)] * ANTENNAS for _ in range(LAYERS)]
    r = [[(0, 0)] * ANTENNAS for _ in range(ANTENNAS)]
    # unused lanes carry stale values that must not reach any sum
    for l in range(LAYERS):
        for a in range(ANTENNAS):
            re = int(rng.integers(-2 ** 15, 2 ** 15))
            hp[l][a] = (re, int(rng.integers(-2 ** 15, 2 ** 15)))
    for a in range(ANTENNAS):
        for b in range(a, ANTENNAS):
            re = int(rng.integers(0, 2 ** 31))
            im = 0 if a == b else int(rng.integers(-2 ** 31, 2 ** 31))
            r[a][b] = (re, im)
    if kind == "zero":
        for l in range(nl):
            for a in range(na):
                hp[l][a] = (0, 0)
        load = int(rng.choice([0, 1, 1000, 2 ** 20]))
        for a in range(na):
            for b in range(a, na):
                r[a][b] = (load if a == b else 0, 0)
        return hp, r
    if kind == "saturated":
        for l in range(nl):
            for a in range(na):
                hp[l][a] = (int(rng.choice([-32768, 32767])), int(rng.choice([-32768, 32767])))
        for a in range(na):
            for b in range(a, na):
                if a == b:
                    r[a][b] = (2 ** 31 - 1, 0)
                else:
                    re = int(rng.integers(-2 ** 20, 2 ** 20))
                    r[a][b] = (re, int(rng.integers(-2 ** 20, 2 ** 20)))
        return hp, r
    amp = 2.0 ** rng.uniform(4, 13)
    hc = (rng.standard_normal((na, nl)) + 1j * rng.standard_normal((na, nl))) * amp / math.sqrt(2)
    for l in range(nl):
        for a in range(na):
            hp[l][a] = (int(np.clip(round(hc[a, l].real), -32768, 32767)),
                        int(np.clip(round(hc[a, l].imag), -32768, 32767)))
    hgrid = amp * g / 2 ** 15
    if kind == "rank":
        # no noise at all, so A has rank nl
        m = np.zeros((na, na))
    else:
        snr_db = rng.uniform(30, 40) if kind == "high" else rng.uniform(0, 30)
        power = max(hgrid ** 2 / 10 ** (snr_db / 10) / 64, 256.0)
        m = hermitian_cov(rng, na, power, int(rng.integers(0, 2)))
    for a in range(na):
        for b in range(a, na):
            v = m[a, b]
            re = int(min(round(v.real), 2 ** 31 - 1))
            im = 0 if a == b else int(np.clip(round(v.imag), -2 ** 31, 2 ** 31 - 1))
            r[a][b] = (max(re, 0) if a == b else int(np.clip(re, -2 ** 31, 2 ** 31 - 1)), im)
    return hp, r


# full-rate job, edge-case job, a full-carrier dft-s-ofdm job, a job of one solve whose tag
# waits alone for its responses, and a dft-s-ofdm job over a power-of-two count
PRB_COUNTS = {0: 24, 1: 8, 5: 273, 6: 1, 7: 16}
SEGMENTS = {6: 4}

KINDS = ["normal"] * 6 + ["high"] * 2 + ["rank", "zero", "saturated"]
EDGE_KINDS = ["zero", "rank", "saturated", "high"]


def make_job(rng, index, first_layers=4):
    na = int(rng.integers(1, 5))
    nl = int(rng.integers(1, na + 1))
    if index <= 1:
        na, nl = 4, 4
    if index == 0:
        nl = first_layers
    # every third job is a single-layer dft-s-ofdm job, and so is the seventh
    dfts = 1 if index % 3 == 2 or index == 7 else 0
    if dfts:
        nl = 1
    job = {
        "antenna_enable": (1 << na) - 1,
        "layer_enable": (1 << nl) - 1,
        "prbs": PRB_COUNTS.get(index, int(rng.integers(1, 9))),
        "dmrs_scale": int(rng.choice([32768, int(rng.integers(16384, 65536))])),
        "cov_log2": int(rng.integers(0, 3)) if index > 1 else 1,
        "segments": SEGMENTS.get(index, int(rng.integers(1, 16)) if index else 3),
        "time2": [int(v) for v in sorted(rng.choice(range(28), 4, replace=False))],
        "slope": [int(rng.integers(-2 ** 23, 2 ** 23)) for _ in range(LAYERS)],
        "rsrp": [int(rng.integers(0, 2 ** 47)) for _ in range(LAYERS)],
        "cfo_sum": [int(rng.integers(-2 ** 31, 2 ** 31)) for _ in range(LAYERS)],
        # first job of a seed runs at full rate for the initiation interval
        "full_rate": 1 if index == 0 else 0,
        "dfts": dfts,
    }
    g = usat(rnd(job["dmrs_scale"] * 46341, 15), 17)
    job["g"] = g
    positions = [p for p in range(4) if (job["segments"] >> p) & 1]
    ngroups = ((job["prbs"] - 1) >> job["cov_log2"]) + 1
    job["cov"] = {}
    job["chan"] = {}
    kinds = {}
    for grp in range(ngroups):
        if index == 0:
            kind = "normal"
        elif index == 1:
            kind = EDGE_KINDS[grp % len(EDGE_KINDS)]
        elif index == 2:
            # an all-zero dft-s-ofdm job, whose segment mean of beta is zero
            kind = "zero"
        else:
            kind = KINDS[int(rng.integers(0, len(KINDS)))]
        kinds[grp] = kind
        _, r = random_case(rng, kind, na, nl, g)
        job["cov"][grp] = r
    for p in positions:
        for prb in range(job["prbs"]):
            kind = kinds[prb >> job["cov_log2"]]
            hp, _ = random_case(rng, kind, na, nl, g)
            cfo = [int(rng.integers(-2 ** 15, 2 ** 15)) for _ in range(LAYERS)]
            job["chan"][p, prb] = (hp, cfo, kind)
    return job


def expected(job):
    """Weights transfers of one job, as lines."""
    lines = []
    solves = []
    g = job["g"]
    ae, le = job["antenna_enable"], job["layer_enable"]
    positions = [p for p in range(4) if (job["segments"] >> p) & 1]
    sinr_sum = [0] * LAYERS
    for ordinal, p in enumerate(positions):
        bank = ordinal & 1
        betas = []
        for prb in range(job["prbs"]):
            hp, cfo, kind = job["chan"][p, prb]
            r = job["cov"][prb >> job["cov_log2"]]
            h = [[(sat(rnd(hp[l][a][0] * g, 15), 16), sat(rnd(hp[l][a][1] * g, 15), 16))
                  for l in range(LAYERS)] for a in range(ANTENNAS)]
            res = solve(h, r, ae, le)
            solves.append((h, r, res, kind, ae, le))
            betas.append(res[0]["beta"])
            fields = [bank, prb]
            for l in range(LAYERS):
                if res[l] is None:
                    fields += [0] * 13
                    continue
                if not job["dfts"]:
                    sinr_sum[l] += res[l]["sinr"]
                fields += [res[l]["e"], res[l]["ib"], res[l]["bb"], res[l]["sinr"], cfo[l]]
                for a in range(ANTENNAS):
                    fields += list(res[l]["w"][a])
            lines.append("prb " + " ".join(str(v) for v in fields))
        last = 1 if ordinal == len(positions) - 1 else 0
        mean_terms = [0, 0, 0]
        if job["dfts"]:
            sinr, ib, bb = bias_terms(segment_mean(betas))
            sinr_sum[0] += sinr * job["prbs"]
            mean_terms = [ib, bb, sinr]
        fields = [bank, last] + mean_terms + job["slope"] + [job["time2"][p]]
        fields += [job["rsrp"][l] if (le >> l) & 1 else 0 for l in range(LAYERS)]
        fields += [job["cfo_sum"][l] if (le >> l) & 1 else 0 for l in range(LAYERS)]
        fields += sinr_sum
        lines.append("header " + " ".join(str(v) for v in fields))
    return lines, solves


def write_stim(jobs, path):
    with open(path, "w") as out:
        for job in jobs:
            out.write("job %d %d %d %d %d %d %d %d %s\n" % (
                job["antenna_enable"], job["layer_enable"], job["prbs"], job["dmrs_scale"],
                job["cov_log2"], job["segments"], job["full_rate"], job["dfts"],
                " ".join(str(v) for v in job["time2"])))
            out.write("slope %s\n" % " ".join(str(v) for v in job["slope"]))
            out.write("sums %s %s\n" % (" ".join(str(v) for v in job["rsrp"]),
                                        " ".join(str(v) for v in job["cfo_sum"])))
            for grp, r in sorted(job["cov"].items()):
                vals = [r[a][a][0] for a in range(ANTENNAS)]
                for a, b in PAIRS:
                    vals += list(r[a][b])
                out.write("cov %d %s\n" % (grp, " ".join(str(v) for v in vals)))
            for (p, prb), (hp, cfo, _) in sorted(job["chan"].items()):
                vals = []
                for l in range(LAYERS):
                    for a in range(ANTENNAS):
                        vals += list(hp[l][a])
                vals += cfo
                out.write("chan %d %d %s\n" % (p, prb, " ".join(str(v) for v in vals)))
            out.write("run\n")
        out.write("end\n")


def check_float(solves):
    """Fixed-point results against the double-precision solve; returns failures."""
    failures = 0
    checked = 0
    worst = [0.0, 0.0, 0.0]
    for h, r, res, kind, ae, le in solves:
        if kind not in ("normal", "high"):
            continue
        act, lay, wf, betaf, smallest = solve_float(h, r, ae, le)
        if smallest < AN_MIN_EIGENVALUE:
            continue
        for j, l in enumerate(lay):
            w = np.array([complex(*res[l]["w"][a]) for a in act]) * 2.0 ** -res[l]["e"]
            err = np.linalg.norm(w - wf[j]) / max(np.linalg.norm(wf[j]), 1e-300)
            beta = res[l]["beta"] / 2 ** 24
            berr = abs(beta - betaf[j])
            sinr_f = min(betaf[j] / max(1 - betaf[j], 1e-300), SINR_MAX)
            sinr_q = res[l]["sinr"] / 256
            db_f = 10 * math.log10(max(sinr_f, 1e-300))
            checked += 1
            worst[0] = max(worst[0], err / (W_REL_TOL + W_AN_ERROR / smallest))
            worst[1] = max(worst[1], berr)
            if db_f >= SINR_MIN_DB:
                derr = abs(10 * math.log10(max(sinr_q, 1e-30)) - db_f)
                worst[2] = max(worst[2], derr)
                if derr > SINR_DB_TOL:
                    failures += 1
            if err > W_REL_TOL + W_AN_ERROR / smallest or berr > BETA_ABS_TOL:
                failures += 1
    print("float check: %d layer solves, worst W error %.2f of its bound, beta %.2e, sinr %.4f dB"
          % (checked, worst[0], worst[1], worst[2]))
    if checked == 0:
        print("float check: nothing checked")
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--stim")
    parser.add_argument("--expect")
    parser.add_argument("--got")
    parser.add_argument("--first-layers", type=int, default=4, choices=range(1, LAYERS + 1))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    random.seed(args.seed)
    jobs = [make_job(rng, i, args.first_layers) for i in range(args.jobs)]
    lines = []
    solves = []
    for job in jobs:
        job_lines, job_solves = expected(job)
        lines += job_lines
        solves += job_solves
    if args.mode == "gen":
        write_stim(jobs, args.stim)
        with open(args.expect, "w") as out:
            out.write("\n".join(lines) + "\n")
        return 0
    failures = check_float(solves)
    with open(args.got) as got_file:
        got = [line.strip() for line in got_file if line.strip()]
    with open(args.expect) as exp_file:
        want = [line.strip() for line in exp_file if line.strip()]
    mismatches = 0
    for index, (g_line, w_line) in enumerate(zip(got, want)):
        if g_line != w_line:
            mismatches += 1
            if mismatches <= 5:
                print("transfer %d\n  got    %s\n  expect %s" % (index, g_line, w_line))
    if len(got) != len(want):
        print("got %d transfers, expected %d" % (len(got), len(want)))
        mismatches += 1
    print("bit-exact check: %d transfers, %d mismatches" % (len(want), mismatches))
    if failures or mismatches:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
