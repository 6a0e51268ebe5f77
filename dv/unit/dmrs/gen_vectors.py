#!/usr/bin/env python3
"""Write the ckd_dmrs bench vectors: jobs, pilot commands and expected pilots.

The Gold sequence comes from py3gpp. The resource mapping follows TS 38.211
section 6.4.1.1.3 for PUSCH without transform precoding, with subcarrier k and
sequence index n counted from common resource block 0. For transform precoding
the pilot of the j-th DMRS RE of the allocation is the j-th value that firmware
wrote for that DMRS symbol, with no cover applied by the block.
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
    for index, layer in enumerate(job["layers"]):
        out.write("layer {index} {nid0} {nid1} {nscid} {group} {delta} {wf_neg} {wt_neg}\n"
                  .format(index=index, **layer))
    for command in job["commands"]:
        entries = command_entries(job, command, sequences)
        out.write(f"cmd {command['pass']} {command['symbol']} {command['pair']} "
                  f"{len(entries)}\n")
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

    keys = sorted(set().union(*(cinit_keys(job) for job in jobs)))
    with multiprocessing.Pool(args.jobs) as pool:
        sequences = dict(zip(keys, pool.map(gold_bits, keys)))

    with open(args.output, "w") as out:
        for job in jobs:
            write_job(out, job, sequences)
    print(f"{args.output}: {len(jobs)} jobs, {len(keys)} sequences")


if __name__ == "__main__":
    main()
