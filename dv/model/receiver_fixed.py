"""Receiver algorithm of one job in the fixed-point formats of the numerics chapter."""

import math

import numpy as np

import dmrs
import fixedpoint as fx
import layout
import tdec

MASK24 = (1 << 24) - 1


def rnd(x, s):
    return fx.rnd(x, s)


def sat(x, n):
    return fx.sat(x, n)


def shr(x, s):
    """rnd for s >= 0, exact scaling up for s < 0 (Python ints or int64 arrays)."""
    if isinstance(x, np.ndarray):
        if np.isscalar(s) or np.ndim(s) == 0:
            s = int(s)
            return rnd(x, s) if s >= 0 else x * (1 << -s)
        s = np.asarray(s, dtype=np.int64)
        up = x * (np.int64(1) << np.maximum(-s, 0))
        pos = np.maximum(s, 1)
        down = (x + (np.int64(1) << (pos - 1))) >> pos
        return np.where(s > 0, down, np.where(s == 0, x, up))
    s = int(s)
    return rnd(x, s) if s >= 0 else x * (1 << -s)


def bitlen(v):
    return int(v).bit_length()


def norm16(v):
    b = bitlen(v)
    m = v >> (b - 16) if b > 16 else v << (16 - b)
    return m, b


def cmul(ar, ai, br, bi, out, shift):
    return fx.cmul(ar, ai, br, bi, out, shift)


def cmulc(ar, ai, br, bi, out, shift):
    return fx.cmul(ar, ai, br, bi, out, shift, conj=True)


def rot(phase):
    s, c = fx.sincos_array(phase)
    return c, s


def angle_of(cr, ci):
    """CORDIC angle of a wide complex value after the 16-bit reduction; 0 for 0."""
    magnitude = abs(int(cr)) | abs(int(ci))
    if magnitude == 0:
        return None
    s = max(0, magnitude.bit_length() - 15)
    z, _ = fx.cordic_vector(int(cr) >> s, int(ci) >> s)
    return z


def pilot_res(job, delta):
    """Allocation subcarriers of the k' = 0 and 1 REs of every pilot index."""
    n = job.prb_count
    if job.dmrs_type2:
        m = np.arange(2 * n)
        return 6 * m + delta, 6 * m + delta + 1
    m = np.arange(3 * n)
    return 4 * m + delta, 4 * m + delta + 2


def cdm_group_of(job, k):
    return (k % 6) >> 1 if job.dmrs_type2 else k % 2


class Geometry:
    """Per-job constants shared by the fixed-point and double-precision models."""

    def __init__(self, job, sequences=None):
        self.job = job
        self.lay = layout.build(job)
        self.count = 12 * job.prb_count
        self.first = 12 * job.prb_start
        self.na = job.num_antennas
        self.nl = job.num_layers
        self.pilots_per_prb = 2 if job.dmrs_type2 else 3
        self.spacing = 6 if job.dmrs_type2 else 4
        self.npilots = self.pilots_per_prb * job.prb_count
        self.res = [pilot_res(job, job.layers[l].delta) for l in range(self.nl)]
        # pilot values in Q2.14 per layer and DMRS symbol over the allocation
        self.pilot = {}
        for number, sym in enumerate(self.lay.dmrs_symbols()):
            values = np.zeros((self.nl, self.count), dtype=np.complex128)
            for l in range(self.nl):
                ks, neg_i, neg_q = dmrs.layer_pilots(job, l, sym.index, sym.second)
                ks = ks - self.first
                if job.dfts:
                    raw = sequences[number] * (1 << 14)
                    values[l, ks] = np.round(raw.real) + 1j * np.round(raw.imag)
                else:
                    values[l, ks] = ((1 - 2 * neg_i.astype(np.int64))
                                     + 1j * (1 - 2 * neg_q.astype(np.int64))) * (1 << 14)
            self.pilot[sym.index] = values
        groups = 3 if job.dmrs_type2 else 2
        k = np.arange(self.count)
        self.group = cdm_group_of(job, k)
        self.residual = self.group < job.cdm_no_data
        self.rprb = (4 if job.dmrs_type2 else 6) * job.cdm_no_data
        self.ngroups = groups
        self.positions = self.lay.positions
        self.times = self.lay.position_time2
        self.nsym = len(self.lay.dmrs_symbols())


def fir_set(m, count):
    return 4 * min(m, 3) + min(count - 1 - m, 3)


def run(job, y, coefficients, sequences=None):
    if job.dfts and job.ptrs_dfts.enable:
        raise NotImplementedError("DFT-s-OFDM PT-RS is not modelled")
    geo = Geometry(job, sequences)
    lay = geo.lay
    na, nl, n = geo.na, geo.nl, job.prb_count
    count, first = geo.count, geo.first
    yr = np.real(y[:na, :, first:first + count]).astype(np.int64)
    yi = np.imag(y[:na, :, first:first + count]).astype(np.int64)
    kk = np.arange(count, dtype=np.int64)
    coef = np.asarray(coefficients, dtype=np.int64)

    # ls values per position, layer, antenna, symbol of the pair, k', pilot index
    def ls_values(pos_index, l):
        start = geo.positions[pos_index]
        out = []
        for second in range(lay.width):
            sym = start + second
            p = geo.pilot[sym][l]
            row = []
            for kp in range(2):
                ks = geo.res[l][kp]
                pr = np.real(p[ks]).astype(np.int64)
                pi = np.imag(p[ks]).astype(np.int64)
                lr, li = cmulc(yr[:, sym, ks], yi[:, sym, ks], pr, pi, 18, 14)
                row.append((ks, lr, li))
            out.append(row)
        return out

    def despread(pos_index, l, slope):
        acc_r = 0
        acc_i = 0
        for row in ls_values(pos_index, l):
            for ks, lr, li in row:
                if slope is not None:
                    phi = (slope * ks) & MASK24
                    pr = (((1 << 7) - phi) & MASK24) >> 8
                    c, s = rot(pr)
                    lr, li = cmul(lr, li, c, s, 18, 15)
                acc_r = acc_r + lr
                acc_i = acc_i + li
        shift = 3 if lay.width == 2 else 2
        return sat(rnd(acc_r, shift), 16), sat(rnd(acc_i, shift), 16)

    npos = len(geo.positions)
    ks_const = 10923 if job.dmrs_type2 else 16384

    # pass 1, timing slope per layer
    slope = [0] * nl
    for l in range(nl):
        cr = 0
        ci = 0
        for p in range(npos):
            dr, di = despread(p, l, None)
            tr, ti = cmulc(dr[:, 1:], di[:, 1:], dr[:, :-1], di[:, :-1], 33, 0)
            cr += int(tr.sum())
            ci += int(ti.sum())
        a = angle_of(cr, ci)
        slope[l] = 0 if a is None else rnd(a * ks_const, 8)

    # pass 2, fir across pilots and per-prb estimates
    count_m = geo.npilots
    sets = np.array([fir_set(m, count_m) for m in range(count_m)])
    taps = coef[sets]
    f = np.zeros((npos, nl, na, count_m, 2), dtype=np.int64)
    hp = np.zeros((npos, nl, na, n, 2), dtype=np.int64)
    for p in range(npos):
        for l in range(nl):
            dr, di = despread(p, l, slope[l])
            pad_r = np.pad(dr, ((0, 0), (3, 3)))
            pad_i = np.pad(di, ((0, 0), (3, 3)))
            acc_r = np.zeros((na, count_m), dtype=np.int64)
            acc_i = np.zeros((na, count_m), dtype=np.int64)
            for t in range(7):
                acc_r += taps[:, t][None, :] * pad_r[:, t:t + count_m]
                acc_i += taps[:, t][None, :] * pad_i[:, t:t + count_m]
            fr = sat(rnd(acc_r, 15), 16)
            fi = sat(rnd(acc_i, 15), 16)
            f[p, l, :, :, 0] = fr
            f[p, l, :, :, 1] = fi
            if job.dmrs_type2:
                hp[p, l, :, :, 0] = sat(rnd(fr[:, 0::2] + fr[:, 1::2], 1), 16)
                hp[p, l, :, :, 1] = sat(rnd(fi[:, 0::2] + fi[:, 1::2], 1), 16)
            else:
                hp[p, l, :, :, 0] = fr[:, 1::3]
                hp[p, l, :, :, 1] = fi[:, 1::3]

    # residuals and covariance
    group_log2 = job.cov_group_log2
    ngroups = ((n - 1) >> group_log2) + 1
    prb_of = kk // 12
    group_of = prb_of >> group_log2
    pilot_of = kk // geo.spacing
    sums = np.zeros((ngroups, na, na, 2), dtype=object)
    phi = [(slope[l] * kk) & MASK24 for l in range(nl)]
    pa = [(((phi[l] + (1 << 7)) & MASK24) >> 8) for l in range(nl)]
    res_k = kk[geo.residual]
    for p, start in enumerate(geo.positions):
        for second in range(lay.width):
            sym = start + second
            er = yr[:, sym, res_k].copy()
            ei = yi[:, sym, res_k].copy()
            acc_r = er.copy()
            acc_i = ei.copy()
            for l in range(nl):
                present = geo.group[res_k] == job.layers[l].cdm_group
                ks = res_k[present]
                m = pilot_of[ks]
                c, s = rot(pa[l][ks])
                frr, fri = cmul(f[p, l, :, m, 0].T, f[p, l, :, m, 1].T, c, s, 16, 15)
                pv = geo.pilot[sym][l][ks]
                qr, qi = cmul(frr, fri, np.real(pv).astype(np.int64),
                              np.imag(pv).astype(np.int64), 18, 14)
                acc_r[:, present] -= qr
                acc_i[:, present] -= qi
            er = sat(acc_r, 16)
            ei = sat(acc_i, 16)
            g = group_of[res_k]
            for a in range(na):
                for b in range(a, na):
                    qr, qi = cmulc(er[a], ei[a], er[b], ei[b], 27, 6)
                    acc_r = np.zeros(ngroups, dtype=np.int64)
                    acc_i = np.zeros(ngroups, dtype=np.int64)
                    np.add.at(acc_r, g, qr)
                    np.add.at(acc_i, g, qi)
                    for gi in range(ngroups):
                        sums[gi, a, b, 0] += int(acc_r[gi])
                        sums[gi, a, b, 1] += int(acc_i[gi])
    cov = np.zeros((ngroups, na, na, 2), dtype=object)
    for gi in range(ngroups):
        prbs = min(n, (gi + 1) << group_log2) - (gi << group_log2)
        samples = geo.rprb * prbs * geo.nsym
        mc, bc = norm16(samples)
        yc = fx.recip(mc)
        for a in range(na):
            for b in range(a, na):
                for part in range(2):
                    cov[gi, a, b, part] = sat(rnd(sums[gi, a, b, part] * yc, 15 + bc), 32)
            cov[gi, a, a, 0] = min(cov[gi, a, a, 0] + job.diag_load, (1 << 31) - 1)
            cov[gi, a, a, 1] = 0

    # cfo per prb and layer, report sums
    w = np.zeros((nl, n), dtype=np.int64)
    if npos >= 2:
        kc = int(math.floor(2 ** 16 * (npos - 1) / (geo.times[-1] - geo.times[0]) + 0.5))
        for l in range(nl):
            for prb in range(n):
                cr = 0
                ci = 0
                for p in range(npos - 1):
                    tr, ti = cmulc(hp[p + 1, l, :, prb, 0], hp[p + 1, l, :, prb, 1],
                                   hp[p, l, :, prb, 0], hp[p, l, :, prb, 1], 33, 0)
                    cr += int(tr.sum())
                    ci += int(ti.sum())
                a = angle_of(cr, ci)
                w[l, prb] = 0 if a is None else sat(rnd(a * kc, 16), 16)
    rsrp_sum = [int((hp[:, l, :, :, 0] ** 2).sum() + (hp[:, l, :, :, 1] ** 2).sum())
                for l in range(nl)]
    cfo_sum = [int(w[l].sum()) for l in range(nl)]

    # weights per segment and prb
    g_scale = fx.usat(rnd(job.dmrs_scale * 46341, 15), 17)
    solves = {}
    for s in range(npos):
        for prb in range(n):
            h = [[(sat(rnd(int(hp[s, l, a, prb, 0]) * g_scale, 15), 16),
                   sat(rnd(int(hp[s, l, a, prb, 1]) * g_scale, 15), 16))
                  for l in range(nl)] for a in range(na)]
            solves[s, prb] = solve(h, cov[prb >> group_log2], na, nl)
    if job.dfts:
        mN, bN = norm16(n)
        yN = fx.recip(mN)
        for s in range(npos):
            total = sum(solves[s, prb]["beta"][0] for prb in range(n))
            beta_seg = min(rnd(total * yN, 15 + bN), (1 << 24) - 1)
            sinr, ib, bb = bias_terms(beta_seg)
            for prb in range(n):
                solves[s, prb]["sinr"][0] = sinr
                solves[s, prb]["ib"][0] = ib
                solves[s, prb]["bb"][0] = bb
    # only positions that some data symbol uses are solved, so only they report
    segments = sorted({sym.position for sym in lay.data_symbols()})
    sinr_sum = [sum(solves[s, prb]["sinr"][l] for s in segments for prb in range(n))
                for l in range(nl)]

    # equalizer and llr per data symbol
    tables = {}
    for s in range(npos):
        tables[s] = (
            np.array([[[solves[s, prb]["w"][l][a][0] for a in range(na)]
                       for l in range(nl)] for prb in range(n)], dtype=np.int64),
            np.array([[[solves[s, prb]["w"][l][a][1] for a in range(na)]
                       for l in range(nl)] for prb in range(n)], dtype=np.int64),
            np.array([[solves[s, prb]["e"][l] for l in range(nl)] for prb in range(n)],
                     dtype=np.int64),
            np.array([[solves[s, prb]["ib"][l] for l in range(nl)] for prb in range(n)],
                     dtype=np.int64),
            np.array([[solves[s, prb]["bb"][l] for l in range(nl)] for prb in range(n)],
                     dtype=np.int64),
            np.array([[solves[s, prb]["sinr"][l] for l in range(nl)] for prb in range(n)],
                     dtype=np.int64))
    def equalize(l, index, s, ks, cpe=0):
        prbs = ks // 12
        wr, wi, exps, ibs, bbs, _ = tables[s]
        acc_r = np.zeros(len(ks), dtype=np.int64)
        acc_i = np.zeros(len(ks), dtype=np.int64)
        for a in range(na):
            pr_, pi_ = cmul(wr[prbs, l, a], wi[prbs, l, a], yr[a, index, ks],
                            yi[a, index, ks], 33, 0)
            acc_r += pr_
            acc_i += pi_
        e = exps[prbs, l] - 20
        ur = sat(shr(acc_r, e), 24)
        ui = sat(shr(acc_i, e), 24)
        ib = ibs[prbs, l]
        bb = bbs[prbs, l] - 1
        o_r = sat(shr(ur * ib, bb), 16)
        o_i = sat(shr(ui * ib, bb), 16)
        phase = (slope[l] * ks) & MASK24
        pr = (((1 << 7) - phase) & MASK24) >> 8
        psi = (pr - w[l, prbs] * (2 * index - geo.times[s]) - cpe) & 0xFFFF
        c, sn = rot(psi)
        return cmul(o_r, o_i, c, sn, 16, 15)

    cpe = ptrs_phase(job, lay, first, equalize)

    equalized = {}
    llrs = {}
    for sym in lay.data_symbols():
        s = sym.position
        ks = layout.data_subcarriers(job, lay, sym) - first
        prbs = ks // 12
        sinrs = tables[s][5]
        xr = np.zeros((nl, len(ks)), dtype=np.int64)
        xi = np.zeros((nl, len(ks)), dtype=np.int64)
        for l in range(nl):
            port = job.take_port(l) if job.has_ptrs() else None
            term = 0 if port is None else interpolate(lay, port, cpe[port], sym)
            xr[l], xi[l] = equalize(l, sym.index, s, ks, term)
        if job.dfts:
            xr[0], xi[0] = tdec.idft(xr[0], xi[0])
        equalized[sym.index] = (xr, xi, sinrs[prbs].T)
        keep = stream_masks(job, lay, sym, ks + first)
        llrs[sym.index] = [llr_layer(xr[l][keep[l]], xi[l][keep[l]], sinrs[prbs, l][keep[l]],
                                     job.layers[l].qm)
                           for l in range(nl)]

    report = reports(job, geo, slope, rsrp_sum, cfo_sum, sinr_sum, len(segments))
    return {"layout": lay, "equalized": equalized, "llr": llrs, "report": report,
            "slope": slope, "cfo": w, "hp": hp, "cov": cov, "solves": solves, "cpe": cpe}


def stream_masks(job, lay, sym, ks):
    """Per layer, which of the symbol's data subcarriers are data for the layer's stream."""
    masks = []
    for lay_entry in job.active_layers():
        own = layout.stream_data_subcarriers(job, lay, sym, lay_entry.stream)
        masks.append(np.isin(ks, own) if len(own) != len(ks) else np.ones(len(ks), dtype=bool))
    return masks


def ptrs_phase(job, lay, first, equalize):
    """Measured CPE per port and PT-RS symbol, signed 16 bits, full turn 2^16."""
    cpe = {}
    if not job.has_ptrs():
        return cpe
    segment = {sym.index: sym.position for sym in lay.symbols}
    for port, symbols in lay.ptrs_symbols.items():
        layer = job.ptrs_port[port].layer
        ks = layout.ptrs_subcarriers(job, port)
        neg_i, neg_q = dmrs.ptrs_reference(job, layer, lay.positions[0], ks)
        a = 1 - 2 * neg_i.astype(np.int64)
        b = 1 - 2 * neg_q.astype(np.int64)
        cpe[port] = {}
        for t in symbols:
            xr, xi = equalize(layer, t, segment[t], ks - first)
            cr = int(np.sum(xr * a + xi * b))
            ci = int(np.sum(xi * a - xr * b))
            angle = angle_of(cr, ci)
            cpe[port][t] = 0 if angle is None else angle
    return cpe


# f = round(2^15 * numerator / denominator), round half up
FRACTION = {(num, den): (2 ** 16 * num + den) // (2 * den)
            for den in range(2, 14) for num in range(1, den)}


def reference_points(lay, port, position):
    """Symbols that anchor the CPE of a segment: its DMRS symbols and the port's PT-RS symbols."""
    points = [lay.positions[position] + i for i in range(lay.width)]
    segment = {sym.index: sym.position for sym in lay.symbols}
    points += [t for t in lay.ptrs_symbols[port] if segment[t] == position]
    return sorted(points)


def interpolate(lay, port, measured, sym):
    """CPE of a data symbol from the reference points of its segment."""
    points = reference_points(lay, port, sym.position)
    value = {t: measured.get(t, 0) for t in points}
    before = [t for t in points if t <= sym.index]
    after = [t for t in points if t >= sym.index]
    if not before or not after:
        return value[before[-1] if before else after[0]]
    r0 = before[-1]
    r1 = after[0]
    if r0 == r1:
        return value[r0]
    d = fx.signed16(value[r1] - value[r0])
    f = FRACTION[sym.index - r0, r1 - r0]
    return fx.signed16(value[r0] + rnd(d * f, 15))


def bias_terms(beta):
    om = (1 << 24) - beta
    mo, bo = norm16(om)
    ro = fx.recip(mo)
    sinr = fx.usat(shr(beta * ro, 7 + bo), 24)
    if beta == 0:
        return sinr, 0, 1
    mb, bb = norm16(beta)
    return sinr, fx.usat(fx.recip(mb), 16), bb


def solve(h, cov, na, nl):
    """MMSE-IRC solve of one PRB: h[a][l] = (re, im) 16-bit, cov[a][b] for a <= b."""
    size = 4
    hh = [[complex_pair(h[a][l]) if a < na and l < nl else (0, 0) for l in range(size)]
          for a in range(size)]

    def a_entry(a, b):
        re = 0
        im = 0
        for l in range(size):
            tr, ti = cmulc(hh[a][l][0], hh[a][l][1], hh[b][l][0], hh[b][l][1], 33, 0)
            re += tr
            im += ti
        if a < na and b < na:
            if a <= b:
                rr, ri = int(cov[a, b, 0]), int(cov[a, b, 1])
            else:
                rr, ri = int(cov[b, a, 0]), -int(cov[b, a, 1])
            re += 64 * rr
            im += 64 * ri
        return re, im

    full = [[a_entry(a, b) for b in range(size)] for a in range(size)]
    largest = max(full[a][a][0] for a in range(size))
    t = (bitlen(max(largest, 0)) - 29) // 2
    shift = 2 * t
    s_mat = [[(sat(shr(full[i][j][0], shift), 32), sat(shr(full[i][j][1], shift), 32))
              for j in range(size)] for i in range(size)]
    for i in range(size):
        s_mat[i][i] = (s_mat[i][i][0], 0)

    y_rec = [0] * size
    b_exp = [0] * size
    f_exp = [7] * size
    lq = [[(0, 0)] * size for _ in range(size)]
    for k in range(size):
        d = s_mat[k][k][0]
        if d <= 0:
            y_rec[k] = 0
            b_exp[k] = 0
            f_exp[k] = 7
            continue
        b = bitlen(d)
        dn = d << (31 - b)
        yk = fx.usat(fx.recip(dn >> 15), 16)
        e = (1 << 46) - dn * yk
        y_rec[k] = fx.usat(yk * (1 << 16) + rnd(yk * e, 30), 32)
        b_exp[k] = b
        s_k = 24 + (b + 1) // 2
        f_exp[k] = 7 + b // 2
        for i in range(k + 1, size):
            lq[i][k] = (sat(rnd(s_mat[i][k][0] * y_rec[k], s_k), 24),
                        sat(rnd(s_mat[i][k][1] * y_rec[k], s_k), 24))
        fk = f_exp[k]
        for i in range(k + 1, size):
            for j in range(k + 1, i + 1):
                lr, li = lq[i][k]
                sr, si = s_mat[j][k]
                pr = lr * sr + li * si
                pi = li * sr - lr * si
                if i == j:
                    s_mat[i][i] = (sat(s_mat[i][i][0] - rnd(pr, fk), 32), 0)
                else:
                    s_mat[i][j] = (sat(s_mat[i][j][0] - rnd(pr, fk), 32),
                                   sat(s_mat[i][j][1] - rnd(pi, fk), 32))

    weights = []
    exps = []
    betas = []
    sinrs = []
    ibs = []
    bbs = []
    for l in range(size):
        zq = [(0, 0)] * size
        for i in range(size):
            re = hh[i][l][0] * (1 << (8 - t))
            im = hh[i][l][1] * (1 << (8 - t))
            for k in range(i):
                lr, li = lq[i][k]
                zr, zi = zq[k]
                re -= rnd(lr * zr - li * zi, f_exp[k])
                im -= rnd(lr * zi + li * zr, f_exp[k])
            zq[i] = (sat(re, 26), sat(im, 26))
        xq = [(0, 0)] * size
        for i in range(size - 1, -1, -1):
            re = shr(zq[i][0] * y_rec[i], b_exp[i] - 1)
            im = shr(zq[i][1] * y_rec[i], b_exp[i] - 1)
            for k in range(i + 1, size):
                lr, li = lq[k][i]
                xr, xi = xq[k]
                re -= rnd(lr * xr + li * xi, f_exp[i])
                im -= rnd(lr * xi - li * xr, f_exp[i])
            xq[i] = (sat(re, 40), sat(im, 40))
        beta = 0
        for i in range(size):
            power = zq[i][0] ** 2 + zq[i][1] ** 2
            beta += rnd(shr(power, b_exp[i] - 7) * y_rec[i], 30)
        beta = min(beta, (1 << 24) - 1)
        magnitude = 0
        for i in range(size):
            magnitude |= abs(xq[i][0]) | abs(xq[i][1])
        sh = max(0, bitlen(magnitude) - 15)
        weights.append([(sat(shr(xq[a][0], sh), 16), sat(-shr(xq[a][1], sh), 16))
                        for a in range(size)])
        exps.append(40 + t - sh)
        betas.append(beta)
        sinr, ib, bb = bias_terms(beta)
        sinrs.append(sinr)
        ibs.append(ib)
        bbs.append(bb)
    return {"w": weights, "e": exps, "beta": betas, "sinr": sinrs, "ib": ibs, "bb": bbs,
            "t": t, "pivots": [s_mat[k][k][0] for k in range(size)]}


def complex_pair(value):
    return int(value[0]), int(value[1])


NM = {1: 2, 2: 2, 4: 10, 6: 42, 8: 170}
KN = {2: 32768, 10: 6554, 42: 1560, 170: 386}
KQ = {2: 11585, 10: 25905, 42: 53090, 170: 106811}


def levels(q):
    """Level of every bit pattern c_0 .. c_(q-1) of one dimension."""
    table = []
    for code in range(1 << q):
        c = [(code >> (q - 1 - j)) & 1 for j in range(q)]
        t = 1
        for j in range(q - 1, 0, -1):
            t = (1 << (q - j)) - (1 - 2 * c[j]) * t
        table.append(((1 - 2 * c[0]) * t, c))
    return table


def _metric(u, q):
    """mt of every bit of one dimension, u in Q5.10 level units."""
    table = levels(q)
    values = np.array([v for v, _ in table], dtype=np.int64)
    bits = np.array([c for _, c in table], dtype=np.int64)
    dist = (u[:, None] * 1 - 1024 * values[None, :]) ** 2
    out = []
    for j in range(q):
        zero = bits[:, j] == 0
        s0 = values[zero][np.argmin(dist[:, zero], axis=1)]
        s1 = values[~zero][np.argmin(dist[:, ~zero], axis=1)]
        out.append((s0 - s1) * (2 * u - 1024 * (s0 + s1)))
    return out


def llr_gain(sinr, nm):
    """Mantissa mg and exponent eg of g = sinr * Kn, so that g ~ mg * 2^eg."""
    g = np.asarray(sinr, dtype=np.int64) * KN[nm]
    eg = np.frexp(g.astype(np.float64))[1].astype(np.int64) - 12
    mg = fx.usat(shr(g, eg), 12)
    zero = g == 0
    return np.where(zero, 0, mg), np.where(zero, 0, eg)


def llr_scale(mg, eg, mt):
    shift = 32 - eg
    value = (mg * mt + (np.int64(1) << (shift - 1))) >> shift
    return np.clip(value, -127, 127)


def llr_layer(xr, xi, sinr, qm):
    """Q5.2 LLRs [re, bit] of one layer."""
    nm = NM[qm]
    mg, eg = llr_gain(sinr, nm)
    if qm == 1:
        odd = (np.arange(len(xr)) % 2) == 1
        ar = np.where(odd, xi, xr)
        ai = np.where(odd, -xr, xi)
        ur = sat(rnd(ar * KQ[nm], 15), 16)
        ui = sat(rnd(ai * KQ[nm], 15), 16)
        mt = 4 * (ur + ui)
        return llr_scale(mg, eg, mt)[:, None]
    q = max(1, qm // 2)
    ur = sat(rnd(xr * KQ[nm], 15), 16)
    ui = sat(rnd(xi * KQ[nm], 15), 16)
    mi = _metric(ur, q)
    mq = _metric(ui, q)
    out = np.zeros((len(xr), qm), dtype=np.int64)
    for j in range(q):
        out[:, 2 * j] = llr_scale(mg, eg, mi[j])
        out[:, 2 * j + 1] = llr_scale(mg, eg, mq[j])
    return out


LG = [int(math.floor(2 ** 16 * 10 * math.log10(1 + (i + 0.5) / 128) + 0.5)) for i in range(128)]


def dbq(v):
    v = int(v)
    if v <= 0:
        return -32768
    b = v.bit_length()
    m8 = v >> (b - 8) if b > 8 else v << (8 - b)
    return rnd((b - 1) * 197283 + LG[m8 - 128], 8)


def reports(job, geo, slope, rsrp_sum, cfo_sum, sinr_sum, segments):
    fields = {key: [0] * 4 for key in ("sinr", "rsrp", "timing", "cfo")}
    n = job.prb_count
    npos = len(geo.positions)
    mN, bN = norm16(n)
    yN = fx.recip(mN)
    for l in range(geo.nl):
        fields["sinr"][l] = sat(dbq(sinr_sum[l]) - dbq(n * segments) - 6165, 16)
        fields["rsrp"][l] = sat(dbq(rsrp_sum[l]) - dbq(n * npos * geo.na) - 22348, 16)
        fields["timing"][l] = sat(rnd(-slope[l], 8), 16)
        w_mean = sat(rnd(cfo_sum[l] * yN, 15 + bN), 16)
        fields["cfo"][l] = sat(rnd(w_mean * 28000, 15), 16)
    return fields


def design_coefficients(max_side=3):
    """Q1.15 FIR sets: a local straight-line fit over the pilots the set can see."""
    sets = np.zeros((16, 7), dtype=np.int64)
    for fir in range(16):
        left = min(fir >> 2, max_side)
        right = min(fir & 3, max_side)
        taps = np.arange(-left, right + 1)
        if len(taps) == 1:
            weights = np.array([1.0])
        else:
            basis = np.vstack([np.ones(len(taps)), taps]).T
            weights = (np.linalg.pinv(basis)[0])
        for t, value in zip(taps, weights):
            sets[fir, t + 3] = min(int(np.floor(value * 2 ** 15 + 0.5)), 32767)
    return sets
