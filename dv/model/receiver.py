"""Receiver algorithm of one job in double precision.

Every step of the numerics chapter runs here with exact arithmetic in place of the
roundings, saturations and tables, and with the same scales, so intermediate values
compare directly with the fixed-point model.
"""

import numpy as np

import dmrs
import layout
from receiver_fixed import NM, Geometry, levels, reference_points, stream_masks


def _turn(x):
    return np.exp(2j * np.pi * x)


def run(job, y, coefficients, sequences=None, mode="float", cpe_correction=True):
    """y[antenna, symbol, subcarrier] complex in grid units."""
    if mode == "fixed":
        import receiver_fixed
        return receiver_fixed.run(job, y, coefficients, sequences)
    if mode != "float":
        raise ValueError(mode)
    if job.dfts and job.ptrs_dfts.enable:
        raise NotImplementedError("DFT-s-OFDM PT-RS is not modelled")
    geo = Geometry(job, sequences)
    lay = geo.lay
    na, nl, n = geo.na, geo.nl, job.prb_count
    count, first = geo.count, geo.first
    grid = y[:na, :, first:first + count]
    kk = np.arange(count)
    coef = np.asarray(coefficients, dtype=np.float64) / 2 ** 15
    pilots = geo.pilot
    npos = len(geo.positions)

    def despread(p, l, slope):
        acc = 0
        for second in range(lay.width):
            sym = geo.positions[p] + second
            for kp in range(2):
                ks = geo.res[l][kp]
                v = grid[:, sym, ks] * np.conj(pilots[sym][l][ks]) / 2 ** 14
                if slope is not None:
                    v = v * _turn(-slope * ks)
                acc = acc + v
        return acc / (4 * lay.width)

    # pass 1
    slope = np.zeros(nl)
    for l in range(nl):
        c = sum(np.sum(d[:, 1:] * np.conj(d[:, :-1]))
                for d in (despread(p, l, None) for p in range(npos)))
        slope[l] = np.angle(c) / (2 * np.pi * geo.spacing) if c != 0 else 0.0

    # pass 2
    m_count = geo.npilots
    sets = [4 * min(m, 3) + min(m_count - 1 - m, 3) for m in range(m_count)]
    taps = coef[sets]
    f = np.zeros((npos, nl, na, m_count), dtype=np.complex128)
    hp = np.zeros((npos, nl, na, n), dtype=np.complex128)
    for p in range(npos):
        for l in range(nl):
            d = np.pad(despread(p, l, slope[l]), ((0, 0), (3, 3)))
            out = sum(taps[:, t][None, :] * d[:, t:t + m_count] for t in range(7))
            f[p, l] = out
            hp[p, l] = (out[:, 0::2] + out[:, 1::2]) / 2 if job.dmrs_type2 else out[:, 1::3]

    # residual covariance
    group_log2 = job.cov_group_log2
    ngroups = ((n - 1) >> group_log2) + 1
    group_of = (kk // 12) >> group_log2
    res_k = kk[geo.residual]
    sums = np.zeros((ngroups, na, na), dtype=np.complex128)
    for p, start in enumerate(geo.positions):
        for second in range(lay.width):
            sym = start + second
            e = grid[:, sym, res_k].copy()
            for l in range(nl):
                present = geo.group[res_k] == job.layers[l].cdm_group
                ks = res_k[present]
                fr = f[p, l][:, ks // geo.spacing] * _turn(slope[l] * ks)
                e[:, present] -= fr * pilots[sym][l][ks] / 2 ** 14
            g = group_of[res_k]
            for gi in range(ngroups):
                sel = e[:, g == gi]
                sums[gi] += sel @ sel.conj().T / 64
    cov = np.zeros_like(sums)
    for gi in range(ngroups):
        prbs = min(n, (gi + 1) << group_log2) - (gi << group_log2)
        cov[gi] = sums[gi] / (geo.rprb * prbs * geo.nsym) + job.diag_load * np.eye(na)

    # cfo in turns per half symbol
    w = np.zeros((nl, n))
    if npos >= 2:
        kc = (npos - 1) / (geo.times[-1] - geo.times[0])
        for l in range(nl):
            c = np.sum(hp[1:, l] * np.conj(hp[:-1, l]), axis=(0, 1))
            w[l] = np.where(c != 0, np.angle(c) / (2 * np.pi) * kc, 0.0)
    rsrp_sum = [float(np.sum(np.abs(hp[:, l]) ** 2)) for l in range(nl)]

    # weights
    g_scale = job.dmrs_scale * np.sqrt(2) / 2 ** 15
    weights = np.zeros((npos, n, nl, na), dtype=np.complex128)
    beta = np.zeros((npos, n, nl))
    for s in range(npos):
        for prb in range(n):
            h = hp[s, :, :, prb].T * g_scale
            a = h @ h.conj().T + 64 * cov[prb >> group_log2]
            if np.any(a):
                x = np.linalg.solve(a, h)
            else:
                x = np.zeros_like(h)
            weights[s, prb] = x.conj().T
            beta[s, prb] = np.real(np.sum(np.conj(h) * x, axis=0))
    if job.dfts:
        beta[:] = beta.mean(axis=1, keepdims=True)
    sinr = beta / (1 - beta)

    # equalizer and llr
    def equalize(index, s, ks, cpe):
        prbs = ks // 12
        acc = np.einsum("kla,ak->lk", weights[s, prbs], grid[:, index, ks])
        b = beta[s, prbs].T
        o = np.where(b > 0, acc / np.where(b > 0, b, 1), 0)
        x = np.zeros_like(o)
        for l in range(nl):
            x[l] = o[l] * _turn(-(slope[l] * ks + w[l, prbs] * (2 * index - geo.times[s])
                                  + cpe[l]))
        return x

    # cpe in turns per port and pt-rs symbol
    segment = {sym.index: sym.position for sym in lay.symbols}
    cpe = {}
    if job.has_ptrs():
        for port, symbols in lay.ptrs_symbols.items():
            layer = job.ptrs_port[port].layer
            ks = layout.ptrs_subcarriers(job, port)
            neg_i, neg_q = dmrs.ptrs_reference(job, layer, lay.positions[0], ks)
            reference = (1 - 2.0 * neg_i) + 1j * (1 - 2.0 * neg_q)
            cpe[port] = {}
            for t in symbols:
                x = equalize(t, segment[t], ks - first, np.zeros(nl))[layer]
                c = np.sum(x * np.conj(reference))
                cpe[port][t] = np.angle(c) / (2 * np.pi) if c != 0 else 0.0

    equalized = {}
    llrs = {}
    for sym in lay.data_symbols():
        s = sym.position
        ks = layout.data_subcarriers(job, lay, sym) - first
        prbs = ks // 12
        term = np.zeros(nl)
        for l in range(nl):
            port = job.take_port(l) if job.has_ptrs() and cpe_correction else None
            if port is not None:
                term[l] = interpolate(lay, port, cpe[port], sym)
        x = equalize(sym.index, s, ks, term)
        if job.dfts:
            x[0] = np.fft.ifft(x[0]) * np.sqrt(len(ks))
        equalized[sym.index] = (x, sinr[s, prbs].T)
        keep = stream_masks(job, lay, sym, ks + first)
        llrs[sym.index] = [llr_layer(x[l][keep[l]], sinr[s, prbs, l][keep[l]], job.layers[l].qm)
                           for l in range(nl)]

    # the mean runs over the segments that data symbols use, as in the fixed-point model
    segments = sorted({sym.position for sym in lay.data_symbols()})
    report = {
        "sinr": [10 * np.log10(max(np.mean(sinr[segments, :, l]), 1e-30)) for l in range(nl)],
        "rsrp": [10 * np.log10(max(rsrp_sum[l] / (n * npos * na), 1e-30) * 2 / 2 ** 30)
                 for l in range(nl)],
        "timing": [-slope[l] * 2 ** 16 for l in range(nl)],
        "cfo": [np.mean(w[l]) * 2 ** 16 * 28000 / 2 ** 15 for l in range(nl)],
    }
    return {"layout": lay, "equalized": equalized, "llr": llrs, "report": report,
            "slope": slope, "cfo": w, "hp": hp, "cov": cov, "beta": beta, "cpe": cpe}


def interpolate(lay, port, measured, sym):
    """CPE in turns of a data symbol, linear between reference points the shorter way."""
    points = reference_points(lay, port, sym.position)
    value = {t: measured.get(t, 0.0) for t in points}
    before = [t for t in points if t <= sym.index]
    after = [t for t in points if t >= sym.index]
    if not before or not after:
        return value[before[-1] if before else after[0]]
    r0 = before[-1]
    r1 = after[0]
    if r0 == r1:
        return value[r0]
    d = (value[r1] - value[r0] + 0.5) % 1.0 - 0.5
    return value[r0] + d * (sym.index - r0) / (r1 - r0)


def _metric(u, q):
    table = levels(q)
    values = np.array([v for v, _ in table], dtype=np.float64)
    bits = np.array([c for _, c in table])
    dist = (u[:, None] - values[None, :]) ** 2
    out = []
    for j in range(q):
        zero = bits[:, j] == 0
        s0 = values[zero][np.argmin(dist[:, zero], axis=1)]
        s1 = values[~zero][np.argmin(dist[:, ~zero], axis=1)]
        out.append((s0 - s1) * (2 * u - (s0 + s1)))
    return out


def llr_layer(x, sinr, qm):
    """LLRs [re, bit] in the Q5.2 scale (0.25 per unit), without the 8-bit clamp."""
    nm = NM[qm]
    gain = 4 * sinr / nm
    if qm == 1:
        odd = (np.arange(len(x)) % 2) == 1
        x = np.where(odd, -1j * x, x)
        u = x * np.sqrt(nm)
        return (gain * 4 * (u.real + u.imag))[:, None]
    q = max(1, qm // 2)
    u = x * np.sqrt(nm)
    mi = _metric(u.real, q)
    mq = _metric(u.imag, q)
    out = np.zeros((len(x), qm))
    for j in range(q):
        out[:, 2 * j] = gain * mi[j]
        out[:, 2 * j + 1] = gain * mq[j]
    return out

