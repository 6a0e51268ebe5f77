#!/usr/bin/env python3
"""Write the ckd_dmrs bench vectors: jobs, pilot commands and expected pilots.

The Gold sequence comes from py3gpp. The resource mapping follows TS 38.211
section 6.4.1.1.3 for PUSCH without transform precoding, with subcarrier k and
sequence index n counted from common resource block 0. For transform precoding
the pilot of the j-th DMRS RE of the allocation is the j-th value that firmware
wrote for that DMRS symbol, with no cover applied by the block.

A PT-RS reference is r(2m + k') of the port's layer in the job's first DMRS
symbol at the PT-RS subcarrier, without w_f and w_t (TS 38.211 section
6.4.1.2.1.1). It is found here from the subcarrier by inverting the DMRS
mapping, apart from the pilot tables above.
"""

import argparse
import multiprocessing
import sys

import numpy as np

try:
    from py3gpp.nrPRBS import nrPRBS
except ImportError as error:
    print(f"py3gpp is required: {error}", file=sys.stderr)
    sys.exit(1)

SYMBOLS_PER_SLOT = 14
SUBCARRIERS_PER_PRB = 12
CARRIER_PRBS = 273
MAX_CARRIER_START = 2199
CHUNK_PRBS = 2
LAYERS = 4
PASS_EST1 = 0
PASS_EST2 = 1
PASS_PTRS = 3
PTRS_PORTS = 4
ABORT_NONE = 0
ABORT_FLUSH = 1
ABORT_RESET = 2
DFTS_PRB_COUNTS = [n for n in range(1, 271)
                   if all(f in (2, 3, 5) for f in
                          [p for p in range(2, n + 1) if n % p == 0 and
                           all(p % d for d in range(2, p))])]


def c_init(slot, symbol, layer, scramble):
    """Second c_init equation of TS 38.211 section 6.4.1.1.1.1."""
    if scramble:
        lambda_bar = layer["group"]
        nscid_bar = 1 - layer["nscid"] if layer["group"] == 1 else layer["nscid"]
    else:
        lambda_bar = 0
        nscid_bar = layer["nscid"]
    nid = layer["nid1"] if nscid_bar else layer["nid0"]
    value = (2**17 * (SYMBOLS_PER_SLOT * slot + symbol + 1) * (2 * nid + 1)
             + 2**17 * (lambda_bar // 2) + 2 * nid + nscid_bar)
    return value % 2**31


def gold_bits(key):
    cinit, length = key
    return np.asarray(nrPRBS(int(cinit), int(length)), dtype=np.uint8)


def layer_map(job, layer, symbol, second, sequences):
    """Carrier-relative subcarrier -> (neg_i, neg_q) of one layer on one symbol."""
    carrier_sc = SUBCARRIERS_PER_PRB * job["carrier_start"]
    low = carrier_sc + SUBCARRIERS_PER_PRB * job["prb_start"]
    high = low + SUBCARRIERS_PER_PRB * job["prb_count"]
    cinit = c_init(job["slot"], symbol, layer, job["scramble"])
    bits = sequences[(cinit, sequence_length(job))]
    delta = layer["delta"]
    spacing = 6 if job["type2"] else 4
    result = {}
    for n in range(low // spacing - 1, high // spacing + 2):
        for kprime in (0, 1):
            if job["type2"]:
                k = 6 * n + kprime + delta
            else:
                k = 4 * n + 2 * kprime + delta
            if n < 0 or not low <= k < high:
                continue
            m = 2 * n + kprime
            flip = (layer["wf_neg"] and kprime == 1) ^ (layer["wt_neg"] and second == 1)
            result[k - carrier_sc] = (int(bits[2 * m]) ^ int(flip),
                                      int(bits[2 * m + 1]) ^ int(flip))
    return result


def sequence_length(job):
    top = SUBCARRIERS_PER_PRB * (job["carrier_start"] + job["prb_start"] + job["prb_count"])
    return 2 * (top // 2 + 4)


def cinit_keys(job):
    keys = set()
    for command in job["commands"]:
        if command["pass"] == PASS_PTRS:
            continue
        symbols = (command["symbol"], command["symbol"] + 1) if command["pair"] else \
            (command["symbol"],)
        for symbol in symbols:
            for index in range(LAYERS):
                if job["enable"] >> index & 1:
                    cinit = c_init(job["slot"], symbol, job["layers"][index], job["scramble"])
                    keys.add((cinit, sequence_length(job)))
    return keys


def entry_order(job, pair):
    """(sc, second) in grid stream order: a pair goes chunk by chunk over both symbols."""
    first = SUBCARRIERS_PER_PRB * job["prb_start"]
    order = []
    prbs = list(range(job["prb_count"]))
    for start in range(0, len(prbs), CHUNK_PRBS if pair else len(prbs)):
        chunk = prbs[start:start + (CHUNK_PRBS if pair else len(prbs))]
        for second in ((0, 1) if pair else (0,)):
            for prb in chunk:
                for sc in range(SUBCARRIERS_PER_PRB):
                    order.append((first + SUBCARRIERS_PER_PRB * prb + sc, second))
    return order


def command_entries(job, command, sequences):
    if command["pass"] == PASS_PTRS:
        return ptrs_entries(job, command, sequences)
    pair = command["pair"]
    maps = {}
    for second in ((0, 1) if pair else (0,)):
        symbol = command["symbol"] + second
        for index in range(LAYERS):
            if job["enable"] >> index & 1:
                maps[(index, second)] = layer_map(job, job["layers"][index], symbol, second,
                                                  sequences)
    order = entry_order(job, pair)
    if job.get("dfts"):
        return dfts_entries(job, command, order)
    entries = []
    for position, (sc, second) in enumerate(order):
        layers = 0
        for index in reversed(range(LAYERS)):
            present, neg_i, neg_q = 0, 0, 0
            lookup = maps.get((index, second), {})
            if sc in lookup:
                present = 1
                neg_i, neg_q = lookup[sc]
            layers = (layers << 3) | (present << 2) | (neg_i << 1) | neg_q
        last = int(position == len(order) - 1)
        symbol = command["symbol"] + second
        entries.append(((sc << 18) | (symbol << 14) | (second << 13) | (last << 12) | layers, 0))
    return entries


def dfts_entries(job, command, order):
    """Layer 0 only, on its comb, with the sequence value of its DMRS RE."""
    first = SUBCARRIERS_PER_PRB * job["prb_start"]
    delta = job["layers"][0]["delta"]
    entries = []
    for position, (sc, second) in enumerate(order):
        k = sc - first
        present = int(k % 2 == delta)
        value = job["values"][command["number"] + second][k // 2] if present else 0
        last = int(position == len(order) - 1)
        symbol = command["symbol"] + second
        entries.append(((sc << 18) | (symbol << 14) | (second << 13) | (last << 12) | (present << 2),
                        value))
    return entries


def ptrs_reference(job, port, prb, sequences):
    """(neg_i, neg_q) of r(2m + k') at the port's RE in allocation PRB prb, covers not applied."""
    layer = job["layers"][port["layer"]]
    symbol = job["ptrs_dmrs_symbol"]
    k = SUBCARRIERS_PER_PRB * (job["carrier_start"] + job["prb_start"] + prb) + port["re_offset"]
    offset = k - layer["delta"]
    if job["type2"]:
        n, kprime = divmod(offset, 6)
    else:
        n, rest = divmod(offset, 4)
        assert rest % 2 == 0
        kprime = rest // 2
    assert kprime in (0, 1)
    m = 2 * n + kprime
    bits = sequences[(c_init(job["slot"], symbol, layer, job["scramble"]),
                      sequence_length(job))]
    return int(bits[2 * m]), int(bits[2 * m + 1])


def ptrs_entries(job, command, sequences):
    """References of one PT-RS symbol in gather order, then the terminator."""
    symbol = command["symbol"]
    entries = []
    for prb in range(job["prb_count"]):
        for index, port in enumerate(job["ports"]):
            if port is None or not port["symbols"] >> symbol & 1:
                continue
            if prb < port["rb_offset"] or (prb - port["rb_offset"]) % port["k"]:
                continue
            neg_i, neg_q = (ptrs_reference(job, port, prb, sequences) if job["ptrs_captured"]
                            else (0, 0))
            entries.append(((symbol << 4) | (index << 2) | (neg_i << 1) | neg_q, 0))
    entries.append(((1 << 8) | (symbol << 4), 0))
    return entries


def ptrs_symbol_mask(symbol_start, symbol_count, dmrs_symbols, time_density):
    """l_ref procedure of TS 38.211 section 6.4.1.2.2.1 over the allocation."""
    mask = 0
    reference = symbol_start
    for symbol in range(symbol_start, symbol_start + symbol_count):
        if symbol in dmrs_symbols:
            reference = symbol
        elif (symbol - reference) % time_density == 0:
            mask |= 1 << symbol
    return mask


def ptrs_re_offsets(layer, type2, kprime=None):
    """Subcarriers within a PRB that are DMRS REs of the layer, optionally of one k'."""
    if type2:
        offsets = [k for k in range(SUBCARRIERS_PER_PRB) if (k - layer["delta"]) % 6 in (0, 1)]
        return [k for k in offsets if kprime is None or (k - layer["delta"]) % 6 == kprime]
    offsets = [k for k in range(SUBCARRIERS_PER_PRB) if (k - layer["delta"]) % 2 == 0]
    return [k for k in offsets if kprime is None or (k - layer["delta"]) % 4 // 2 == kprime]


def ptrs_rb_limit(prb_count, k):
    return prb_count % k or k


def ptrs_job(rng, name, type2, pair, prb_count, ports, positions, carrier_start=None,
             prb_start=None, backpressure=0, ref_backpressure=0, empty_symbols=(), covers=True,
             capture=True, abort=ABORT_NONE, abort_after=0, layers=None, estimate=True):
    """A CP-OFDM job with PT-RS ports: estimation of every position, then a PassPtrs command for
    every PT-RS symbol and for each symbol in empty_symbols. ports maps a port to its layer,
    K, L and, optionally, k_ref^RB and k_ref^RE."""
    if carrier_start is None:
        carrier_start = int(rng.integers(0, MAX_CARRIER_START + 1))
    if prb_start is None:
        prb_start = int(rng.integers(0, CARRIER_PRBS - prb_count + 1))
    if layers is None:
        layers = [random_layer(rng, type2) for _ in range(LAYERS)]
        for layer in layers:
            if covers:
                layer["wf_neg"], layer["wt_neg"] = 1, 1
    dmrs = set()
    for symbol in positions:
        dmrs.update((symbol, symbol + 1) if pair else (symbol,))
    enable = 0
    job_ports = [None] * PTRS_PORTS
    for index, spec in ports.items():
        layer = layers[spec["layer"]]
        enable |= 1 << spec["layer"]
        k = spec["k"]
        rb_offset = spec.get("rb_offset",
                             int(rng.integers(0, ptrs_rb_limit(prb_count, k))))
        assert rb_offset < ptrs_rb_limit(prb_count, k)
        re_offset = spec.get("re_offset", int(rng.choice(
            ptrs_re_offsets(layer, type2, spec.get("kprime")))))
        assert re_offset in ptrs_re_offsets(layer, type2)
        job_ports[index] = {
            "layer": spec["layer"], "k": k, "re_offset": re_offset, "rb_offset": rb_offset,
            "prbs": -(-(prb_count - rb_offset) // k),
            "symbols": ptrs_symbol_mask(0, SYMBOLS_PER_SLOT, dmrs, spec["l"]),
        }
    union = 0
    for port in job_ports:
        union |= port["symbols"] if port else 0
    ptrs_symbols = sorted(set(s for s in range(SYMBOLS_PER_SLOT) if union >> s & 1) |
                          set(empty_symbols))
    commands = []
    if estimate:
        for pass_ in (PASS_EST1, PASS_EST2):
            for position, symbol in enumerate(positions):
                if pass_ == PASS_EST1 and position == 0 and not capture:
                    continue
                commands.append({"pass": pass_, "symbol": symbol, "pair": int(pair),
                                 "position": position})
    for symbol in ptrs_symbols:
        commands.append({"pass": PASS_PTRS, "symbol": symbol, "pair": 0, "position": 0})
    return {
        "name": name, "carrier_start": carrier_start, "prb_start": prb_start,
        "prb_count": prb_count, "type2": int(type2), "slot": int(rng.integers(0, 20)),
        "scramble": int(rng.integers(0, 2)), "enable": enable, "layers": layers,
        "commands": commands, "backpressure": backpressure, "abort": abort,
        "abort_after": abort_after, "ports": job_ports, "ref_backpressure": ref_backpressure,
        "ptrs_dmrs_symbol": positions[0], "ptrs_captured": int(capture and estimate),
    }


def ptrs_jobs(rng):
    jobs = []
    # type 1, single symbol, two ports with K 2 and 4 and rb offsets
    jobs.append(ptrs_job(rng, "ptrs_type1_single", False, False, 23,
                         {0: {"layer": 0, "k": 2, "l": 1, "rb_offset": 0, "kprime": 1},
                          2: {"layer": 1, "k": 4, "l": 2, "rb_offset": 2, "kprime": 0}},
                         [2, 11], carrier_start=1500))
    # type 2, single symbol, three ports, K 4 with the largest offset
    jobs.append(ptrs_job(rng, "ptrs_type2_single", True, False, 19,
                         {1: {"layer": 2, "k": 4, "l": 1, "rb_offset": 2, "kprime": 1},
                          2: {"layer": 0, "k": 2, "l": 4, "rb_offset": 0, "kprime": 0},
                          3: {"layer": 1, "k": 4, "l": 2, "rb_offset": 1, "kprime": 1}},
                         [3, 7, 11], backpressure=30, ref_backpressure=40))
    # type 1 double symbol, four ports on four layers, w_t on every layer
    jobs.append(ptrs_job(rng, "ptrs_type1_double_four", False, True, 31,
                         {0: {"layer": 3, "k": 2, "l": 1}, 1: {"layer": 2, "k": 2, "l": 2},
                          2: {"layer": 1, "k": 4, "l": 1}, 3: {"layer": 0, "k": 4, "l": 4}},
                         [2, 10], ref_backpressure=30))
    # type 2 double symbol, four ports, one PRB at the carrier top
    jobs.append(ptrs_job(rng, "ptrs_type2_double_edge", True, True, 1,
                         {0: {"layer": 0, "k": 2, "l": 1}, 1: {"layer": 1, "k": 4, "l": 1},
                          2: {"layer": 2, "k": 2, "l": 2}, 3: {"layer": 3, "k": 4, "l": 2}},
                         [0], carrier_start=MAX_CARRIER_START, prb_start=CARRIER_PRBS - 1,
                         backpressure=30, ref_backpressure=30))
    # full band, the largest store, no backpressure; symbol 2 is a DMRS symbol with no PT-RS
    jobs.append(ptrs_job(rng, "ptrs_full_band", False, False, CARRIER_PRBS,
                         {0: {"layer": 0, "k": 2, "l": 1}, 1: {"layer": 1, "k": 4, "l": 1},
                          2: {"layer": 2, "k": 2, "l": 2}, 3: {"layer": 3, "k": 4, "l": 4}},
                         [2, 11], carrier_start=0, prb_start=0, empty_symbols=(2,)))
    jobs.append(ptrs_job(rng, "ptrs_full_band_type2", True, False, CARRIER_PRBS,
                         {3: {"layer": 0, "k": 2, "l": 1}, 0: {"layer": 3, "k": 2, "l": 1}},
                         [2], carrier_start=37, prb_start=0, ref_backpressure=50))
    # one port, covers clear, an empty symbol between PT-RS symbols
    jobs.append(ptrs_job(rng, "ptrs_one_port_empty", False, False, 5,
                         {2: {"layer": 1, "k": 2, "l": 2, "rb_offset": 0}},
                         [2, 9], covers=False, empty_symbols=(9,), backpressure=60,
                         ref_backpressure=60))
    # flush after the capture, then PT-RS commands alone must read a cleared store
    ports = {0: {"layer": 0, "k": 2, "l": 1, "rb_offset": 1, "re_offset": None},
             1: {"layer": 1, "k": 2, "l": 1, "rb_offset": 0, "re_offset": None}}
    layers = [random_layer(rng, 0) for _ in range(LAYERS)]
    for spec in ports.values():
        spec["re_offset"] = int(rng.choice(ptrs_re_offsets(layers[spec["layer"]], 0)))
    first = ptrs_job(rng, "ptrs_flush_after_capture", False, False, 40, ports, [2, 7],
                     carrier_start=11, prb_start=50, layers=layers, backpressure=30,
                     abort=ABORT_FLUSH, abort_after=40 * SUBCARRIERS_PER_PRB + 100)
    jobs.append(first)
    jobs.append(ptrs_job(rng, "ptrs_cleared_after_flush", False, False, 40, ports, [2, 7],
                         carrier_start=11, prb_start=50, layers=layers, estimate=False,
                         ref_backpressure=20))
    # the same job again captures afresh
    jobs.append(ptrs_job(rng, "ptrs_after_flush", False, False, 40, ports, [2, 7],
                         carrier_start=11, prb_start=50, layers=layers, ref_backpressure=20))
    # flush in mid-capture, then a job on other layers
    jobs.append(ptrs_job(rng, "ptrs_flush_mid_capture", True, True, 12,
                         {0: {"layer": 1, "k": 2, "l": 1}, 3: {"layer": 0, "k": 4, "l": 1}},
                         [4], backpressure=30, abort=ABORT_FLUSH, abort_after=150))
    jobs.append(ptrs_job(rng, "ptrs_after_mid_flush", True, True, 12,
                         {1: {"layer": 3, "k": 2, "l": 1}, 2: {"layer": 2, "k": 4, "l": 2}},
                         [4], backpressure=30, ref_backpressure=30))
    # flush while references are sent, K 4 with k_ref^RB 3, then a job on the other layers
    jobs.append(ptrs_job(rng, "ptrs_flush_mid_refs", False, False, 16,
                         {0: {"layer": 2, "k": 4, "l": 1, "rb_offset": 3, "kprime": 1},
                          1: {"layer": 3, "k": 2, "l": 1, "rb_offset": 1}},
                         [2], backpressure=30, ref_backpressure=30, abort=ABORT_FLUSH,
                         abort_after=2 * 16 * SUBCARRIERS_PER_PRB + 20))
    jobs.append(ptrs_job(rng, "ptrs_after_ref_flush", False, False, 16,
                         {0: {"layer": 0, "k": 4, "l": 2, "rb_offset": 3},
                          1: {"layer": 1, "k": 2, "l": 2, "rb_offset": 1}},
                         [2], ref_backpressure=30))
    # reset while references are sent, then the whole job from reset
    jobs.append(ptrs_job(rng, "ptrs_reset_mid_refs", False, False, 9,
                         {0: {"layer": 0, "k": 2, "l": 1}, 1: {"layer": 1, "k": 2, "l": 1}},
                         [2], backpressure=30, ref_backpressure=30, abort=ABORT_RESET,
                         abort_after=2 * 9 * SUBCARRIERS_PER_PRB + 5))
    for index in range(8):
        type2 = bool(rng.integers(0, 2))
        pair = bool(rng.integers(0, 2))
        prb_count = int(rng.integers(1, 24)) if rng.integers(0, 3) else int(rng.integers(24, 274))
        count = int(rng.integers(1, PTRS_PORTS + 1))
        layer_choice = rng.permutation(LAYERS)[:count]
        port_choice = rng.permutation(PTRS_PORTS)[:count]
        ports = {int(p): {"layer": int(l), "k": int(rng.choice([2, 4])),
                          "l": int(rng.choice([1, 2, 4]))}
                 for p, l in zip(port_choice, layer_choice)}
        first = int(rng.integers(0, 4))
        positions = [first] + ([first + 8] if rng.integers(0, 2) else [])
        jobs.append(ptrs_job(rng, f"ptrs_random_{index}", type2, pair, prb_count, ports,
                             positions, covers=bool(rng.integers(0, 2)),
                             backpressure=int(rng.choice([0, 30])),
                             ref_backpressure=int(rng.choice([0, 30, 60]))))
    return jobs


def dfts_job(rng, name, prb_count, pair, positions, fast, prb_start=None, backpressure=0,
             abort=ABORT_NONE, abort_after=0):
    """A one-layer transform-precoded job: estimation commands and one sequence per DMRS symbol."""
    if prb_start is None:
        prb_start = int(rng.integers(0, CARRIER_PRBS - prb_count + 1))
    group = int(rng.integers(0, 2))
    layers = [random_layer(rng, 0) for _ in range(LAYERS)]
    layers[0]["group"] = group
    layers[0]["delta"] = group
    width = 2 if pair else 1
    symbols = [int(s) for s in sorted(rng.choice(np.arange(0, SYMBOLS_PER_SLOT - 1, 2 if pair
                                                           else 1), positions, replace=False))]
    commands = []
    for pass_ in (PASS_EST1, PASS_EST2):
        for index, symbol in enumerate(symbols):
            commands.append({"pass": pass_, "symbol": symbol, "pair": int(pair),
                             "number": width * index})
    values = [[int(v) for v in rng.integers(0, 2**32, 6 * prb_count, dtype=np.uint64)]
              for _ in range(width * positions)]
    return {
        "name": name, "carrier_start": int(rng.integers(0, 120)), "prb_start": prb_start,
        "prb_count": prb_count, "type2": 0, "slot": int(rng.integers(0, 20)),
        "scramble": int(rng.integers(0, 2)), "enable": 1, "layers": layers,
        "commands": commands, "backpressure": backpressure, "abort": abort,
        "abort_after": abort_after, "dfts": 1, "fast": int(fast), "values": values,
    }


def dfts_jobs(rng):
    jobs = []
    # the largest allocation fills at one cycle per beat; its last beat holds 4 values
    jobs.append(dfts_job(rng, "dr10_largest_270prb", 270, False, 2, True, prb_start=3))
    # 240 PRBs fill every value of the last beat
    jobs.append(dfts_job(rng, "dr10_full_last_beat_240prb", 240, False, 2, True, prb_start=0))
    jobs.append(dfts_job(rng, "dfts_pairs_270prb", 270, True, 2, True, prb_start=0))
    jobs.append(dfts_job(rng, "dfts_one_prb_top_edge", 1, False, 3, False,
                         prb_start=CARRIER_PRBS - 1, backpressure=30))
    jobs.append(dfts_job(rng, "dfts_flush_mid_symbol", 20, False, 2, False, backpressure=30,
                         abort=ABORT_FLUSH, abort_after=70))
    jobs.append(dfts_job(rng, "dfts_after_flush", 18, False, 4, False, backpressure=30))
    for index in range(8):
        pair = bool(rng.integers(0, 2))
        jobs.append(dfts_job(rng, f"dfts_random_{index}",
                             int(rng.choice(DFTS_PRB_COUNTS)), pair,
                             int(rng.integers(1, 3 if pair else 5)), bool(rng.integers(0, 2)),
                             backpressure=int(rng.choice([0, 30, 60]))))
    return jobs


def random_layer(rng, type2):
    group = int(rng.integers(0, 3 if type2 else 2))
    return {
        "nid0": int(rng.integers(0, 65536)),
        "nid1": int(rng.integers(0, 65536)),
        "nscid": int(rng.integers(0, 2)),
        "group": group,
        "delta": 2 * group if type2 else group,
        "wf_neg": int(rng.integers(0, 2)),
        "wt_neg": int(rng.integers(0, 2)),
    }


def random_commands(rng, pair_allowed, count):
    commands = []
    for _ in range(count):
        pair = int(pair_allowed and rng.integers(0, 2))
        symbol = int(rng.integers(0, SYMBOLS_PER_SLOT - 1 if pair else SYMBOLS_PER_SLOT))
        commands.append({"pass": int(rng.integers(PASS_EST1, PASS_EST2 + 1)),
                         "symbol": symbol, "pair": pair})
    return commands


def random_job(rng, name):
    type2 = int(rng.integers(0, 2))
    layers = [random_layer(rng, type2) for _ in range(LAYERS)]
    if rng.integers(0, 4) == 0:
        enable = int(rng.integers(1, 16))
    else:
        enable = (1 << int(rng.integers(1, LAYERS + 1))) - 1
    if rng.integers(0, 5) == 0:
        carrier_start = int(rng.integers(0, MAX_CARRIER_START + 1))
    else:
        carrier_start = int(rng.integers(0, 120))
    prb_count = int(rng.integers(1, 24)) if rng.integers(0, 4) else int(rng.integers(24, 120))
    prb_start = int(rng.integers(0, CARRIER_PRBS - prb_count + 1))
    return {
        "name": name,
        "carrier_start": carrier_start,
        "prb_start": prb_start,
        "prb_count": prb_count,
        "type2": type2,
        "slot": int(rng.integers(0, 20)),
        "scramble": int(rng.integers(0, 2)),
        "enable": enable,
        "layers": layers,
        "commands": random_commands(rng, True, int(rng.integers(1, 4))),
        "backpressure": int(rng.choice([0, 30, 60])),
        "abort": ABORT_NONE,
        "abort_after": 0,
    }


def fixed_layer(nid0, nid1, nscid, group, type2, wf_neg=0, wt_neg=0):
    return {"nid0": nid0, "nid1": nid1, "nscid": nscid, "group": group,
            "delta": 2 * group if type2 else group, "wf_neg": wf_neg, "wt_neg": wt_neg}


def directed_jobs():
    jobs = []
    base = {"scramble": 1, "backpressure": 30, "abort": ABORT_NONE, "abort_after": 0}

    # N_ID 65535 at the last slot and symbol 13, lambda 1 swaps n_SCID
    for type2 in (0, 1):
        layers = [fixed_layer(65535, 65535, 0, 0, type2), fixed_layer(65535, 65535, 0, 1, type2),
                  fixed_layer(1234, 65535, 1, 1, type2),
                  fixed_layer(65535, 65535, 1, 2 if type2 else 0, type2, 1, 1)]
        jobs.append(dict(base, name=f"cinit_corner_type{type2 + 1}", carrier_start=17,
                         prb_start=3, prb_count=5, type2=type2, slot=19, enable=15,
                         layers=layers,
                         commands=[{"pass": PASS_EST1, "symbol": 13, "pair": 0},
                                   {"pass": PASS_EST2, "symbol": 12, "pair": 1}]))

    # largest CRB: carrier start 2199 and PRB 272
    for type2 in (0, 1):
        layers = [fixed_layer(7, 9, 0, 0, type2, 1, 1), fixed_layer(7, 9, 1, 1, type2, 0, 1),
                  fixed_layer(501, 502, 0, 1, type2, 1, 0), fixed_layer(3, 4, 1, 0, type2)]
        jobs.append(dict(base, name=f"largest_crb_type{type2 + 1}",
                         carrier_start=MAX_CARRIER_START, prb_start=CARRIER_PRBS - 1,
                         prb_count=1, type2=type2, slot=11, enable=15, layers=layers,
                         commands=[{"pass": PASS_EST1, "symbol": 2, "pair": 1},
                                   {"pass": PASS_EST2, "symbol": 11, "pair": 0}]))

    # one PRB at the top edge of a carrier with a nonzero start
    for type2 in (0, 1):
        layers = [fixed_layer(1000 + i, 2000 + i, i & 1, 0, type2) for i in range(LAYERS)]
        jobs.append(dict(base, name=f"top_edge_type{type2 + 1}", carrier_start=1031,
                         prb_start=CARRIER_PRBS - 1, prb_count=1, type2=type2, slot=4,
                         enable=1, scramble=0, layers=layers,
                         commands=[{"pass": PASS_EST1, "symbol": 3, "pair": 0}]))

    # full band with no backpressure, back to back commands
    layers = [fixed_layer(321, 654, 0, g, 0, g, 1 - g) for g in (0, 1, 0, 1)]
    jobs.append(dict(base, name="full_band", carrier_start=0, prb_start=0,
                     prb_count=CARRIER_PRBS, type2=0, slot=0, enable=15, layers=layers,
                     backpressure=0,
                     commands=[{"pass": PASS_EST1, "symbol": 2, "pair": 0},
                               {"pass": PASS_EST1, "symbol": 11, "pair": 0},
                               {"pass": PASS_EST2, "symbol": 2, "pair": 0}]))

    # type 2 double symbol, four layers under time covers
    layers = [fixed_layer(40, 41, 0, 0, 1, 0, 0), fixed_layer(40, 41, 0, 0, 1, 1, 1),
              fixed_layer(40, 41, 0, 1, 1, 0, 1), fixed_layer(40, 41, 0, 2, 1, 1, 0)]
    jobs.append(dict(base, name="type2_double_covers", carrier_start=52, prb_start=11,
                     prb_count=9, type2=1, slot=7, enable=15, layers=layers, backpressure=0,
                     commands=[{"pass": PASS_EST1, "symbol": 0, "pair": 1},
                               {"pass": PASS_EST1, "symbol": 9, "pair": 1},
                               {"pass": PASS_EST2, "symbol": 0, "pair": 1},
                               {"pass": PASS_EST2, "symbol": 9, "pair": 1}]))

    # flush in mid-command, then the next job must match its own run
    layers = [fixed_layer(77, 88, 1, 0, 0) for _ in range(LAYERS)]
    jobs.append(dict(base, name="flush_mid_command", carrier_start=5, prb_start=20,
                     prb_count=10, type2=0, slot=3, enable=3, layers=layers,
                     abort=ABORT_FLUSH, abort_after=37,
                     commands=[{"pass": PASS_EST1, "symbol": 2, "pair": 0},
                               {"pass": PASS_EST1, "symbol": 7, "pair": 0}]))

    # reset in mid-pair, then the job again from the first cycle after reset
    layers = [fixed_layer(9, 65000, g & 1, g, 1, g & 1, 1) for g in (0, 1, 2, 0)]
    jobs.append(dict(base, name="reset_mid_pair", carrier_start=300, prb_start=100,
                     prb_count=7, type2=1, slot=18, enable=15, layers=layers,
                     abort=ABORT_RESET, abort_after=50,
                     commands=[{"pass": PASS_EST2, "symbol": 4, "pair": 1},
                               {"pass": PASS_EST2, "symbol": 10, "pair": 0}]))
    return jobs


def write_job(out, job, sequences):
    out.write(f"case {job['name']}\n")
    out.write("job {carrier_start} {prb_start} {prb_count} {type2} {slot} {scramble} {enable} "
              "{backpressure} {abort} {abort_after}\n".format(**job))
    if job.get("dfts"):
        out.write(f"dfts {job['fast']}\n")
    if job.get("ports"):
        out.write(f"ptrs {job['ref_backpressure']}\n")
        for index, port in enumerate(job["ports"]):
            if port is not None:
                out.write("port {index} {layer} {density4} {re_offset} {rb_offset} {prbs} "
                          "{symbols}\n".format(index=index, density4=int(port["k"] == 4),
                                                **port))
    for index, layer in enumerate(job["layers"]):
        out.write("layer {index} {nid0} {nid1} {nscid} {group} {delta} {wf_neg} {wt_neg}\n"
                  .format(index=index, **layer))
    for command in job["commands"]:
        entries = command_entries(job, command, sequences)
        out.write(f"cmd {command['pass']} {command['symbol']} {command['pair']} "
                  f"{command.get('position', 0)} {len(entries)}\n")
        out.write("".join(f"{entry:08x} {value:08x}\n" for entry, value in entries))
        if job.get("dfts"):
            # the sequences of the command's symbols, in fill order
            symbols = job["values"][command["number"]:command["number"] + 1 + command["pair"]]
            out.write(f"seq {len(symbols)} {len(symbols[0])}\n")
            for values in symbols:
                out.write("".join(f"{value:08x}\n" for value in values))
    out.write("end\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--output", required=True)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--random-jobs", type=int, default=24)
    parser.add_argument("--jobs", type=int, default=2, help="worker processes for py3gpp")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    jobs = directed_jobs()
    jobs += [random_job(rng, f"random_{index}") for index in range(args.random_jobs)]
    jobs += dfts_jobs(rng)
    jobs += ptrs_jobs(rng)

    keys = sorted(set().union(*(cinit_keys(job) for job in jobs)))
    with multiprocessing.Pool(args.jobs) as pool:
        sequences = dict(zip(keys, pool.map(gold_bits, keys)))

    with open(args.output, "w") as out:
        for job in jobs:
            write_job(out, job, sequences)
    print(f"{args.output}: {len(jobs)} jobs, {len(keys)} sequences")


if __name__ == "__main__":
    main()
