"""DMRS for PUSCH without transform precoding (TS 38.211 sections 5.2.1 and 6.4.1.1)."""

import numpy as np

GOLD_OFFSET = 1600
SYMBOLS_PER_SLOT = 14

# TS 38.211 table 6.4.1.1.3-3, single-symbol DMRS, indexed by duration l_d;
# each entry holds the positions after l0 for additional positions 0 to 3
_SINGLE_A = {
    4: ((), (), (), ()),
    5: ((), (), (), ()),
    6: ((), (), (), ()),
    7: ((), (), (), ()),
    8: ((), (7,), (7,), (7,)),
    9: ((), (7,), (7,), (7,)),
    10: ((), (9,), (6, 9), (6, 9)),
    11: ((), (9,), (6, 9), (6, 9)),
    12: ((), (9,), (6, 9), (5, 8, 11)),
    13: ((), (11,), (7, 11), (5, 8, 11)),
    14: ((), (11,), (7, 11), (5, 8, 11)),
}
_SINGLE_B = {
    1: ((), (), (), ()),
    2: ((), (), (), ()),
    3: ((), (), (), ()),
    4: ((), (), (), ()),
    5: ((), (4,), (4,), (4,)),
    6: ((), (4,), (4,), (4,)),
    7: ((), (4,), (4,), (4,)),
    8: ((), (6,), (3, 6), (3, 6)),
    9: ((), (6,), (3, 6), (3, 6)),
    10: ((), (8,), (4, 8), (3, 6, 9)),
    11: ((), (8,), (4, 8), (3, 6, 9)),
    12: ((), (10,), (5, 10), (3, 6, 9)),
    13: ((), (10,), (5, 10), (3, 6, 9)),
    14: ((), (10,), (5, 10), (3, 6, 9)),
}

# table 6.4.1.1.3-4, double-symbol DMRS, additional positions 0 and 1
_DOUBLE_A = {
    4: ((), ()),
    5: ((), ()),
    6: ((), ()),
    7: ((), ()),
    8: ((), ()),
    9: ((), ()),
    10: ((), (8,)),
    11: ((), (8,)),
    12: ((), (8,)),
    13: ((), (10,)),
    14: ((), (10,)),
}
_DOUBLE_B = {
    5: ((), ()),
    6: ((), ()),
    7: ((), ()),
    8: ((), (5,)),
    9: ((), (5,)),
    10: ((), (7,)),
    11: ((), (7,)),
    12: ((), (9,)),
    13: ((), (9,)),
    14: ((), (9,)),
}


def dmrs_positions(mapping_type_b, symbol_start, symbol_count, double_symbol,
                   additional_positions, typea_pos3):
    """Return the first symbol of every DMRS position in slot numbering, or None."""
    if symbol_count < 1 or symbol_start + symbol_count > SYMBOLS_PER_SLOT:
        return None
    if mapping_type_b:
        duration = symbol_count
        l0 = 0
        origin = symbol_start
    else:
        # type A counts the duration and the positions from the slot start
        duration = symbol_start + symbol_count
        l0 = 3 if typea_pos3 else 2
        origin = 0
        if additional_positions == 3 and typea_pos3:
            return None
    table = (_DOUBLE_B if mapping_type_b else _DOUBLE_A) if double_symbol else \
        (_SINGLE_B if mapping_type_b else _SINGLE_A)
    row = table.get(duration)
    if row is None or additional_positions >= len(row):
        return None
    positions = [origin + l0] + [origin + p for p in row[additional_positions]]
    width = 2 if double_symbol else 1
    for p in positions:
        if p < symbol_start or p + width > symbol_start + symbol_count:
            return None
    return positions


def c_init(slot_number, symbol, nid0, nid1, nscid, cdm_group, cdm_scramble_en):
    """Second c_init equation of TS 38.211 section 6.4.1.1.1.1, modulo 2^31."""
    if cdm_scramble_en:
        lambda_bar = cdm_group
        nscid_bar = 1 - nscid if cdm_group == 1 else nscid
    else:
        lambda_bar = 0
        nscid_bar = nscid
    nid = nid1 if nscid_bar else nid0
    value = (2 ** 17 * (SYMBOLS_PER_SLOT * slot_number + symbol + 1) * (2 * nid + 1)
             + 2 ** 17 * (lambda_bar // 2) + 2 * nid + nscid_bar)
    return value % 2 ** 31


def _m_sequence(initial, taps, length):
    # x(n+31) depends on x(n) and x(n+1..3) only, so 28 bits can be produced per step
    x = np.zeros(length + 31, dtype=np.uint8)
    x[:31] = initial
    n = 0
    while n < length:
        step = min(28, length - n)
        acc = np.zeros(step, dtype=np.uint8)
        for t in taps:
            acc ^= x[n + t:n + t + step]
        x[n + 31:n + 31 + step] = acc
        n += step
    return x


def gold(cinit, start, length):
    """Bits c(start) .. c(start + length - 1) of TS 38.211 section 5.2.1."""
    total = GOLD_OFFSET + start + length
    x1_init = np.zeros(31, dtype=np.uint8)
    x1_init[0] = 1
    x2_init = np.array([(cinit >> i) & 1 for i in range(31)], dtype=np.uint8)
    x1 = _m_sequence(x1_init, (0, 3), total)
    x2 = _m_sequence(x2_init, (0, 1, 2, 3), total)
    first = GOLD_OFFSET + start
    return x1[first:first + length] ^ x2[first:first + length]


def pilot_subcarriers(dmrs_type2, delta):
    """Subcarriers within a PRB (type 1) or a half PRB pair grouping, with k' of each."""
    if dmrs_type2:
        ks = [(6 * n + kp + delta, 2 * n + kp) for n in range(2) for kp in range(2)]
    else:
        ks = [(4 * n + 2 * kp + delta, 2 * n + kp) for n in range(3) for kp in range(2)]
    return ks


def pilots_per_prb(dmrs_type2):
    return 4 if dmrs_type2 else 6


def cdm_group_subcarriers(dmrs_type2, cdm_group):
    """Subcarriers of one PRB that a CDM group occupies, in increasing order."""
    delta = 2 * cdm_group if dmrs_type2 else cdm_group
    return sorted(k for k, _ in pilot_subcarriers(dmrs_type2, delta))


def layer_pilots(job, layer, symbol, second, covers=True):
    """QPSK pilot signs of one layer over the allocation of one DMRS symbol.

    Returns (subcarrier, neg_i, neg_q) arrays with carrier-relative subcarriers,
    the w_f and w_t covers applied unless covers is false.
    """
    lay = job.layers[layer]
    per_prb = pilots_per_prb(job.dmrs_type2)
    cinit = c_init(job.slot_number, symbol, lay.nid0, lay.nid1, lay.nscid,
                   lay.cdm_group, job.cdm_scramble_en)
    first_index = per_prb * (job.carrier_start + job.prb_start)
    bits = gold(cinit, 2 * first_index, 2 * per_prb * job.prb_count)
    subcarriers = []
    neg_i = []
    neg_q = []
    for prb in range(job.prb_count):
        for k, m in pilot_subcarriers(job.dmrs_type2, lay.delta):
            kprime = m % 2
            index = per_prb * prb + m
            flip = covers and ((lay.wf_neg and kprime == 1) ^ (lay.wt_neg and second == 1))
            subcarriers.append(12 * (job.prb_start + prb) + k)
            neg_i.append(int(bits[2 * index]) ^ int(flip))
            neg_q.append(int(bits[2 * index + 1]) ^ int(flip))
    order = np.argsort(subcarriers, kind="stable")
    return (np.array(subcarriers)[order], np.array(neg_i, dtype=np.uint8)[order],
            np.array(neg_q, dtype=np.uint8)[order])


def ptrs_reference(job, layer, first_dmrs, subcarriers):
    """PT-RS signs at carrier subcarriers: the layer's DMRS at l_0 without w_f and w_t."""
    ks, neg_i, neg_q = layer_pilots(job, layer, first_dmrs, 0, covers=False)
    where = np.searchsorted(ks, subcarriers)
    assert np.array_equal(ks[where], subcarriers), "PT-RS RE off the layer's DMRS subcarriers"
    return neg_i[where], neg_q[where]
