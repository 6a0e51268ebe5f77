#!/usr/bin/env python3
"""Reference for descriptor validation and mode decode, and the vector writer
of the ckd_cmd_decode unit testbench."""

import argparse
import random
import sys

SYMBOLS = 14
LAYERS = 4
ANTENNAS = 4
STREAMS = 4
POSITIONS = 4
CARRIER_PRBS = 273
# the configuration's MaxPrbs, set from the command line
MAX_PRBS = CARRIER_PRBS
SUBCARRIERS = 12

ERRORS = (
    "NONE", "SLOT_NUMBER", "CARRIER_START", "PRB_RANGE", "SYMBOLS", "DMRS_CONFIG",
    "LAYERS_ANTENNAS", "MODULATION", "STREAM_MODULATION", "CDM_GROUP", "BPSK_CP_OFDM",
    "DFTS_LAYERS", "DFTS_DATA_IN_DMRS", "DFTS_PRB_COUNT", "COV_GROUP", "GRID_ALIGN",
    "LLR_ALIGN",
)
ERR = {name: code for code, name in enumerate(ERRORS)}

# TS 38.211 table 6.4.1.1.3-3, PUSCH single-symbol DMRS without intra-slot
# frequency hopping: l_d, mapping type A pos0..pos3, mapping type B pos0..pos3
SINGLE_TABLE = (
    ("<4", "-", "-", "-", "-", "l0", "l0", "l0", "l0"),
    ("4", "l0", "l0", "l0", "l0", "l0", "l0", "l0", "l0"),
    ("5", "l0", "l0", "l0", "l0", "l0", "l0,4", "l0,4", "l0,4"),
    ("6", "l0", "l0", "l0", "l0", "l0", "l0,4", "l0,4", "l0,4"),
    ("7", "l0", "l0", "l0", "l0", "l0", "l0,4", "l0,4", "l0,4"),
    ("8", "l0", "l0,7", "l0,7", "l0,7", "l0", "l0,6", "l0,3,6", "l0,3,6"),
    ("9", "l0", "l0,7", "l0,7", "l0,7", "l0", "l0,6", "l0,3,6", "l0,3,6"),
    ("10", "l0", "l0,9", "l0,6,9", "l0,6,9", "l0", "l0,8", "l0,4,8", "l0,3,6,9"),
    ("11", "l0", "l0,9", "l0,6,9", "l0,6,9", "l0", "l0,8", "l0,4,8", "l0,3,6,9"),
    ("12", "l0", "l0,9", "l0,6,9", "l0,5,8,11", "l0", "l0,10", "l0,5,10", "l0,3,6,9"),
    ("13", "l0", "l0,11", "l0,7,11", "l0,5,8,11", "l0", "l0,10", "l0,5,10", "l0,3,6,9"),
    ("14", "l0", "l0,11", "l0,7,11", "l0,5,8,11", "l0", "l0,10", "l0,5,10", "l0,3,6,9"),
)

# table 6.4.1.1.3-4, double-symbol DMRS: l_d, type A pos0 pos1, type B pos0 pos1
DOUBLE_TABLE = (
    ("<4", "-", "-", "-", "-"),
    ("4", "l0", "l0", "-", "-"),
    ("5", "l0", "l0", "l0", "l0"),
    ("6", "l0", "l0", "l0", "l0"),
    ("7", "l0", "l0", "l0", "l0"),
    ("8", "l0", "l0", "l0", "l0,5"),
    ("9", "l0", "l0", "l0", "l0,5"),
    ("10", "l0", "l0,8", "l0", "l0,7"),
    ("11", "l0", "l0,8", "l0", "l0,7"),
    ("12", "l0", "l0,8", "l0", "l0,9"),
    ("13", "l0", "l0,10", "l0", "l0,9"),
    ("14", "l0", "l0,10", "l0", "l0,9"),
)


def _parse_tables():
    """{(double, type_b, l_d, additional): tuple of l-bar, 'l0' kept symbolic}"""
    table = {}
    for double, rows, columns in ((0, SINGLE_TABLE, 4), (1, DOUBLE_TABLE, 2)):
        for row in rows:
            durations = range(1, 4) if row[0] == "<4" else (int(row[0]),)
            for type_b in (0, 1):
                for additional in range(columns):
                    cell = row[1 + type_b * columns + additional]
                    if cell == "-":
                        continue
                    for duration in durations:
                        table[(double, type_b, duration, additional)] = tuple(cell.split(","))
    return table


POSITION_TABLE = _parse_tables()


class Desc:
    """Descriptor fields with their widths, in the vector file order."""

    FIELDS = (
        ("tag", 32), ("slot_seq", 16), ("slot_number", 5), ("end_of_slot", 1), ("irq", 1),
        ("carrier_start", 12), ("prb_start", 9), ("prb_count", 9), ("symbol_start", 4),
        ("symbol_count", 4), ("mapping_type_b", 1), ("dmrs_type2", 1), ("double_symbol", 1),
        ("additional_positions", 2), ("typea_pos3", 1), ("cdm_no_data", 2),
        ("cdm_scramble_en", 1), ("dmrs_scale", 16), ("num_layers", 3), ("num_antennas", 3),
        ("dfts", 1), ("cov_group_log2", 3), ("fir_bank", 1), ("diag_load", 32),
        ("symbol_stride", 32), ("seq_stride", 32), ("seq_base", 64),
    )
    LAYER_FIELDS = (
        ("stream", 2), ("qm", 4), ("cdm_group", 2), ("delta", 3), ("wf_neg", 1), ("wt_neg", 1),
        ("nscid", 1), ("nid0", 16), ("nid1", 16),
    )

    def __init__(self, rng):
        for name, width in self.FIELDS:
            setattr(self, name, rng.getrandbits(width))
        self.layers = [{name: rng.getrandbits(width) for name, width in self.LAYER_FIELDS}
                       for _ in range(LAYERS)]
        self.grid_base = [rng.getrandbits(64) for _ in range(ANTENNAS)]
        self.llr_base = [rng.getrandbits(64) for _ in range(STREAMS)]
        self.ring_index = rng.getrandbits(16)

    def check_widths(self):
        for name, width in self.FIELDS:
            assert 0 <= getattr(self, name) < (1 << width), name
        for layer in self.layers:
            for name, width in self.LAYER_FIELDS:
                assert 0 <= layer[name] < (1 << width), name

    def values(self):
        out = [getattr(self, name) for name, _ in self.FIELDS]
        for layer in self.layers:
            out += [layer[name] for name, _ in self.LAYER_FIELDS]
        return out + self.grid_base + self.llr_base + [self.ring_index]


def is_smooth(count):
    if count < 1:
        return False
    for factor in (2, 3, 5):
        while count % factor == 0:
            count //= factor
    return count == 1


def cdm_group_subcarriers(type2, group):
    """Subcarriers of one PRB that a CDM group occupies, TS 38.211 section 6.4.1.1.3."""
    if type2:
        return {6 * n + k + 2 * group for n in range(2) for k in range(2)} & set(range(12))
    return {4 * n + 2 * k + group for n in range(3) for k in range(2)} & set(range(12))


def dmrs_data_res(d):
    used = set()
    for group in range(d.cdm_no_data):
        used |= cdm_group_subcarriers(d.dmrs_type2, group)
    return SUBCARRIERS - len(used)


def table_entry(d):
    duration = d.symbol_count if d.mapping_type_b else d.symbol_start + d.symbol_count
    return POSITION_TABLE.get((d.double_symbol, d.mapping_type_b, duration,
                               d.additional_positions))


def symbols_ok(d):
    return d.symbol_count != 0 and d.symbol_start + d.symbol_count <= SYMBOLS


def dmrs_ok(d):
    if table_entry(d) is None:
        return False
    if not d.mapping_type_b and d.typea_pos3 and d.additional_positions == 3:
        return False
    if d.double_symbol and d.additional_positions > 1:
        return False
    if d.mapping_type_b:
        l0, origin = 0, d.symbol_start
    else:
        l0, origin = (3 if d.typea_pos3 else 2), 0
    width = 2 if d.double_symbol else 1
    for item in table_entry(d):
        first = origin + (l0 if item == "l0" else int(item))
        if first < d.symbol_start or first + width > d.symbol_start + d.symbol_count:
            return False
    return True


def positions(d):
    """First symbol of each DMRS position in slot numbering, [] when the symbol
    or DMRS rule fails."""
    if not (symbols_ok(d) and dmrs_ok(d)):
        return []
    if d.mapping_type_b:
        l0, origin = 0, d.symbol_start
    else:
        l0, origin = (3 if d.typea_pos3 else 2), 0
    return [origin + (l0 if item == "l0" else int(item)) for item in table_entry(d)]


def enabled_layers(d):
    return [i for i in range(LAYERS) if i < d.num_layers]


def enabled_streams(d):
    return sorted({d.layers[i]["stream"] for i in enabled_layers(d)})


def has_data_re(d):
    """The allocation keeps at least one data RE."""
    starts = positions(d)
    width = 2 if d.double_symbol else 1
    for l in range(d.symbol_start, d.symbol_start + d.symbol_count):
        dmrs = any(first <= l < first + width for first in starts)
        if not dmrs or dmrs_data_res(d) > 0:
            return True
    return False


def validate(d):
    layers = [d.layers[i] for i in enabled_layers(d)]
    groups = 3 if d.dmrs_type2 else 2
    rules = [
        d.slot_number > 19,
        d.carrier_start > 2199,
        d.prb_count == 0 or d.prb_start + d.prb_count > CARRIER_PRBS or d.prb_count > MAX_PRBS,
        not symbols_ok(d),
        not dmrs_ok(d) or not has_data_re(d),
        not (1 <= d.num_layers <= 4 and 1 <= d.num_antennas <= 4
             and d.num_layers <= d.num_antennas),
        any(lay["qm"] not in (1, 2, 4, 6, 8) for lay in layers),
        any(a["stream"] == b["stream"] and a["qm"] != b["qm"] for a in layers for b in layers),
        d.cdm_no_data == 0 or d.cdm_no_data > groups
        or any(lay["cdm_group"] >= d.cdm_no_data
               or lay["delta"] != (2 * lay["cdm_group"] if d.dmrs_type2 else lay["cdm_group"])
               for lay in layers),
        not d.dfts and any(lay["qm"] == 1 for lay in layers),
        d.dfts and d.num_layers > 1,
        d.dfts and (d.dmrs_type2 or d.cdm_no_data != 2),
        d.dfts and not is_smooth(d.prb_count),
        d.cov_group_log2 > 4,
        any(d.grid_base[a] % 4 for a in range(ANTENNAS) if a < d.num_antennas)
        or d.symbol_stride % 4 or (d.dfts and (d.seq_base % 4 or d.seq_stride % 4)),
        any(d.llr_base[s] % 32 for s in enabled_streams(d)),
    ]
    for code, failed in enumerate(rules, start=1):
        if failed:
            return code
    return 0


def decode(d):
    """Expected error code and decoded fields beyond the plain copies."""
    starts = positions(d)
    width = 2 if d.double_symbol else 1
    time2 = [2 * l + width - 1 for l in starts]
    data_res = dmrs_data_res(d)
    symbol_map = []
    res_per_prb = 0
    for l in range(SYMBOLS):
        allocated = d.symbol_start <= l < d.symbol_start + d.symbol_count
        dmrs = second = False
        position = 0
        for index, first in enumerate(starts):
            if first <= l < first + width:
                dmrs, second, position = True, l > first, index
        data = allocated and (not dmrs or data_res > 0)
        if data and not dmrs and starts:
            # nearest in time, the earlier one on a tie
            position = min(range(len(starts)), key=lambda p: (abs(time2[p] - 2 * l), p))
        if data:
            res_per_prb += data_res if dmrs else SUBCARRIERS
        symbol_map.append((int(dmrs), int(data), int(second), position))
    # round(2^16 (P - 1) / span) of the position times, 0 for one position
    cfo_scale = 0
    if len(starts) > 1:
        span = time2[-1] - time2[0]
        cfo_scale = round(65536 * (len(starts) - 1) / span)
    stream_bytes = []
    for stream in range(STREAMS):
        bits = sum(d.layers[i]["qm"] for i in enabled_layers(d)
                   if d.layers[i]["stream"] == stream)
        stream_bytes.append(min(d.prb_count * res_per_prb * bits, (1 << 24) - 1))
    layer_enable = sum(1 << i for i in enabled_layers(d))
    antenna_enable = sum(1 << a for a in range(ANTENNAS) if a < d.num_antennas)
    stream_enable = sum(1 << s for s in enabled_streams(d))
    return {
        "error": validate(d),
        "layer_enable": layer_enable,
        "antenna_enable": antenna_enable,
        "stream_enable": stream_enable,
        "stream_bytes": stream_bytes,
        "num_positions": len(starts),
        "cfo_scale": cfo_scale,
        "position_symbol": starts + [0] * (POSITIONS - len(starts)),
        "position_time2": time2 + [0] * (POSITIONS - len(starts)),
        "symbol_map": symbol_map,
        "ties": sum(1 for l in range(SYMBOLS) if _is_tie(starts, time2, symbol_map[l], l)),
    }


def _is_tie(starts, time2, entry, l):
    dmrs, data = entry[0], entry[1]
    if dmrs or not data or len(starts) < 2:
        return False
    distances = sorted(abs(t - 2 * l) for t in time2)
    return distances[0] == distances[1]


def expected_values(e):
    out = [e["error"], e["layer_enable"], e["antenna_enable"], e["stream_enable"]]
    out += e["stream_bytes"]
    out += [e["num_positions"]] + e["position_symbol"] + e["position_time2"] + [e["cfo_scale"]]
    for entry in e["symbol_map"]:
        out += list(entry)
    return out


# descriptors that pass every rule


def cell_possible(double, type_b, duration, additional, pos3):
    """A table cell that some allocation can use: every DMRS symbol inside it."""
    if not type_b and pos3 and additional == 3:
        return False
    entry = POSITION_TABLE.get((double, type_b, duration, additional))
    if entry is None:
        return False
    l0 = 0 if type_b else (3 if pos3 else 2)
    width = 2 if double else 1
    return all((l0 if item == "l0" else int(item)) + width <= duration for item in entry)


def valid_desc(rng, double=None, type_b=None, additional=None, duration=None, pos3=None,
               dfts=None):
    d = Desc(rng)
    d.double_symbol = rng.getrandbits(1) if double is None else double
    d.mapping_type_b = rng.getrandbits(1) if type_b is None else type_b
    if pos3 is None:
        pos3 = rng.getrandbits(1)
    d.typea_pos3 = pos3
    choices = [key for key in POSITION_TABLE
               if key[0] == d.double_symbol and key[1] == d.mapping_type_b
               and (additional is None or key[3] == additional)
               and (duration is None or key[2] == duration)
               and cell_possible(key[0], key[1], key[2], key[3], pos3)]
    _, _, d_len, d.additional_positions = rng.choice(choices)
    if d.mapping_type_b:
        d.symbol_count = d_len
        d.symbol_start = rng.randint(0, SYMBOLS - d_len)
    else:
        l0 = 3 if pos3 else 2
        d.symbol_start = rng.choice([0, 0, rng.randint(0, min(l0, d_len - 1))])
        d.symbol_count = d_len - d.symbol_start
    d.slot_number = rng.randint(0, 19)
    d.carrier_start = rng.choice([0, 2199, rng.randint(0, 2199)])
    d.dfts = (rng.random() < 0.25) if dfts is None else dfts
    if d.dfts:
        d.dmrs_type2, d.cdm_no_data = 0, 2
        d.prb_count = rng.choice([n for n in range(1, MAX_PRBS + 1) if is_smooth(n)])
        d.num_antennas = rng.randint(1, 4)
        d.num_layers = 1
    else:
        d.dmrs_type2 = rng.getrandbits(1)
        d.cdm_no_data = rng.randint(1, 3 if d.dmrs_type2 else 2)
        d.prb_count = rng.choice([1, MAX_PRBS, rng.randint(1, MAX_PRBS)])
        d.num_antennas = rng.randint(1, 4)
        d.num_layers = rng.randint(1, d.num_antennas)
    d.prb_start = rng.randint(0, CARRIER_PRBS - d.prb_count)
    stream_qm = [rng.choice((1, 2, 4, 6, 8) if d.dfts else (2, 4, 6, 8)) for _ in range(STREAMS)]
    for i in range(d.num_layers):
        layer = d.layers[i]
        layer["stream"] = rng.randint(0, STREAMS - 1)
        layer["qm"] = stream_qm[layer["stream"]]
        layer["cdm_group"] = rng.randint(0, d.cdm_no_data - 1)
        layer["delta"] = 2 * layer["cdm_group"] if d.dmrs_type2 else layer["cdm_group"]
    if not has_data_re(d):
        # every symbol is dmrs, so keep a cdm group with data
        d.dfts = 0
        d.cdm_no_data = 1
        for i in range(d.num_layers):
            d.layers[i]["cdm_group"] = 0
            d.layers[i]["delta"] = 0
            if d.layers[i]["qm"] == 1:
                d.layers[i]["qm"] = 2
        stream_qm = {d.layers[i]["stream"]: d.layers[i]["qm"] for i in range(d.num_layers)}
        for i in range(d.num_layers):
            d.layers[i]["qm"] = stream_qm[d.layers[i]["stream"]]
    d.cov_group_log2 = rng.randint(0, 4)
    for a in range(d.num_antennas):
        d.grid_base[a] &= ~3
    d.symbol_stride &= ~3
    if d.dfts:
        d.seq_base &= ~3
        d.seq_stride &= ~3
    for s in range(STREAMS):
        d.llr_base[s] &= ~31
    assert validate(d) == 0
    return d


# one change per rule, each breaking exactly that rule on a valid descriptor


def _break(rng, d, code):
    if code == ERR["SLOT_NUMBER"]:
        d.slot_number = rng.randint(20, 31)
    elif code == ERR["CARRIER_START"]:
        d.carrier_start = rng.randint(2200, 4095)
    elif code == ERR["PRB_RANGE"]:
        if rng.random() < 0.3:
            d.prb_count = 0
        elif MAX_PRBS < CARRIER_PRBS and rng.random() < 0.5:
            # inside the carrier, above the configuration
            d.prb_count = rng.choice([MAX_PRBS + 1, rng.randint(MAX_PRBS + 1, CARRIER_PRBS)])
            d.prb_start = rng.randint(0, CARRIER_PRBS - d.prb_count)
        else:
            d.prb_count = rng.randint(1, 511)
            d.prb_start = rng.randint(max(0, CARRIER_PRBS + 1 - d.prb_count), 511)
    elif code == ERR["SYMBOLS"]:
        if rng.random() < 0.3:
            d.symbol_count = 0
        else:
            d.symbol_start = rng.randint(1, 15)
            d.symbol_count = rng.randint(max(1, SYMBOLS + 1 - d.symbol_start), 15)
    elif code == ERR["DMRS_CONFIG"]:
        choice = rng.randint(0, 2)
        if choice == 0:
            d.mapping_type_b, d.typea_pos3, d.additional_positions = 0, 1, 3
            d.double_symbol = 0
            d.symbol_start = 0
            d.symbol_count = rng.randint(12, 14)
        elif choice == 1:
            d.double_symbol = 1
            d.additional_positions = rng.randint(2, 3)
        else:
            # a duration with no row: type A below 4, double type B below 5
            d.mapping_type_b = rng.getrandbits(1)
            d.double_symbol = rng.getrandbits(1)
            d.additional_positions = rng.randint(0, 1)
            shortest = (5 if d.double_symbol else 1) if d.mapping_type_b else 4
            if shortest == 1:
                d.mapping_type_b = 0
                shortest = 4
            d.symbol_count = rng.randint(1, shortest - 1)
            d.symbol_start = 0
    elif code == ERR["LAYERS_ANTENNAS"]:
        choice = rng.randint(0, 3)
        if choice == 0:
            d.num_layers = 0
        elif choice == 1:
            d.num_layers = rng.randint(5, 7)
        elif choice == 2:
            d.num_antennas = rng.choice([0, 5, 6, 7])
        else:
            d.num_antennas = rng.randint(1, 3)
            d.num_layers = rng.randint(d.num_antennas + 1, 4)
    elif code == ERR["MODULATION"]:
        i = rng.randint(0, max(0, d.num_layers - 1)) if 1 <= d.num_layers <= 4 else 0
        d.layers[i]["qm"] = rng.choice([0, 3, 5, 7, 9, 10, 15])
    elif code == ERR["STREAM_MODULATION"]:
        i = rng.randint(0, 3)
        j = rng.choice([k for k in range(4) if k != i])
        d.num_layers = max(d.num_layers, i + 1, j + 1)
        d.num_antennas = max(d.num_antennas, d.num_layers)
        d.layers[j]["stream"] = d.layers[i]["stream"]
        d.layers[j]["qm"] = rng.choice([q for q in (2, 4, 6, 8) if q != d.layers[i]["qm"]])
    elif code == ERR["CDM_GROUP"]:
        choice = rng.randint(0, 3)
        i = rng.randint(0, d.num_layers - 1) if 1 <= d.num_layers <= 4 else 0
        if choice == 0:
            d.cdm_no_data = 0
        elif choice == 1:
            d.dmrs_type2, d.cdm_no_data = 0, 3
        elif choice == 2:
            d.layers[i]["cdm_group"] = rng.randint(d.cdm_no_data, 3)
            d.layers[i]["delta"] = (2 if d.dmrs_type2 else 1) * d.layers[i]["cdm_group"] & 7
        else:
            good = (2 if d.dmrs_type2 else 1) * d.layers[i]["cdm_group"]
            d.layers[i]["delta"] = rng.choice([v for v in range(8) if v != good])
    elif code == ERR["BPSK_CP_OFDM"]:
        d.dfts = 0
        for i in enabled_layers(d):
            d.layers[i]["qm"] = 1
    elif code == ERR["DFTS_LAYERS"]:
        d.dfts = 1
        d.num_layers = rng.randint(2, 4)
        d.num_antennas = rng.randint(d.num_layers, 4)
    elif code == ERR["DFTS_DATA_IN_DMRS"]:
        d.dfts = 1
        if rng.random() < 0.5:
            d.dmrs_type2 = 1
        else:
            d.cdm_no_data = rng.choice([0, 1, 3])
    elif code == ERR["DFTS_PRB_COUNT"]:
        d.dfts = 1
        d.prb_count = rng.choice([n for n in range(1, MAX_PRBS + 1) if not is_smooth(n)])
        d.prb_start = rng.randint(0, CARRIER_PRBS - d.prb_count)
    elif code == ERR["COV_GROUP"]:
        d.cov_group_log2 = rng.randint(5, 7)
    elif code == ERR["GRID_ALIGN"]:
        choice = rng.randint(0, 3)
        low = rng.randint(1, 3)
        if choice == 0 and 1 <= d.num_antennas <= 4:
            d.grid_base[rng.randint(0, d.num_antennas - 1)] |= low
        elif choice == 1:
            d.symbol_stride |= low
        elif choice == 2:
            d.dfts = 1
            d.seq_base |= low
        else:
            d.dfts = 1
            d.seq_stride |= low
    elif code == ERR["LLR_ALIGN"]:
        streams = enabled_streams(d) or [0]
        d.llr_base[rng.choice(streams)] |= rng.randint(1, 31)


def vectors(seed, count):
    rng = random.Random(seed)
    out = []

    # every table cell, each mapping type, both l0, single and double symbol
    for (double, type_b, duration, additional) in sorted(POSITION_TABLE):
        for pos3 in (0, 1):
            if not cell_possible(double, type_b, duration, additional, pos3):
                continue
            for _ in range(2):
                out.append(valid_desc(rng, double, type_b, additional, duration, pos3))

    # allocations that hold only dmrs and no cdm group with data
    for _ in range(6):
        d = valid_desc(rng, double=0, type_b=1, duration=1, dfts=0)
        d.cdm_no_data = 3 if d.dmrs_type2 else 2
        out.append(d)

    # every rule alone, then with a lower rule broken too
    for code in range(1, len(ERRORS)):
        for _ in range(12):
            d = valid_desc(rng)
            _break(rng, d, code)
            out.append(d)
        for _ in range(4):
            d = valid_desc(rng)
            _break(rng, d, code)
            _break(rng, d, rng.randint(1, code))
            out.append(d)

    # random: valid, broken in places, or fully random fields
    while len(out) < count:
        kind = rng.random()
        if kind < 0.1:
            d = Desc(rng)
        else:
            d = valid_desc(rng)
            for _ in range(rng.choice([0, 0, 1, 1, 2, 3])):
                _break(rng, d, rng.randint(1, len(ERRORS) - 1))
        out.append(d)
    return out


def check_coverage(descs, results):
    """Fail the run when the vectors miss a point the testbench must cover."""
    missing = []
    codes = {r["error"] for r in results}
    missing += [f"error {ERRORS[c]}" for c in range(len(ERRORS)) if c not in codes]
    cells = set()
    for d, r in zip(descs, results):
        if r["error"] == 0:
            duration = d.symbol_count if d.mapping_type_b else d.symbol_start + d.symbol_count
            cells.add((d.double_symbol, d.mapping_type_b, duration, d.additional_positions,
                       d.typea_pos3))
    for (double, type_b, duration, additional) in POSITION_TABLE:
        for pos3 in (0, 1):
            if not cell_possible(double, type_b, duration, additional, pos3):
                continue
            if (double, type_b, duration, additional, pos3) not in cells:
                missing.append(f"table cell {(double, type_b, duration, additional, pos3)}")
    if not any(r["ties"] and r["error"] == 0 for r in results):
        missing.append("segment tie")
    if not any(r["ties"] and r["error"] == 0 and d.double_symbol
               for d, r in zip(descs, results)):
        missing.append("segment tie with double-symbol DMRS")
    if not any(r["error"] == ERR["DMRS_CONFIG"] and dmrs_ok(d) and not has_data_re(d)
               for d, r in zip(descs, results)):
        missing.append("allocation without a data RE")
    if not any(r["num_positions"] == 4 and r["error"] == 0 for r in results):
        missing.append("four positions")
    if not any(r["error"] == 0 and d.prb_count == MAX_PRBS for d, r in zip(descs, results)):
        missing.append("a valid job of MaxPrbs PRBs")
    if MAX_PRBS < CARRIER_PRBS and not any(
            r["error"] == ERR["PRB_RANGE"] and d.prb_count > MAX_PRBS
            and d.prb_start + d.prb_count <= CARRIER_PRBS for d, r in zip(descs, results)):
        missing.append("a PRB count above MaxPrbs inside the carrier")
    return missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--out", required=True)
    parser.add_argument("--max-prbs", type=int, default=CARRIER_PRBS,
                        help="MaxPrbs of the configuration under test")
    args = parser.parse_args()
    global MAX_PRBS
    MAX_PRBS = args.max_prbs

    descs = vectors(args.seed, args.count)
    results = [decode(d) for d in descs]
    missing = check_coverage(descs, results)
    if missing:
        for item in missing:
            print(f"decode_ref: not covered: {item}", file=sys.stderr)
        return 1

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(descs)}\n")
        for d, r in zip(descs, results):
            d.check_widths()
            handle.write(" ".join(f"{v:x}" for v in d.values() + expected_values(r)) + "\n")
    tally = [0] * len(ERRORS)
    for r in results:
        tally[r["error"]] += 1
    print("decode_ref: " + ", ".join(f"{ERRORS[c]} {n}" for c, n in enumerate(tally)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
