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
PTRS_PORTS = 4
# rows of the PT-RS group pattern table, TS 38.211 table 6.4.1.2.2.2-1, with the fewest
# PRBs that the interface chapter's validation rule asks of each
PTRS_PATTERNS = {(2, 2): 1, (2, 4): 1, (4, 2): 1, (4, 4): 2, (8, 4): 4}

ERRORS = (
    "NONE", "SLOT_NUMBER", "CARRIER_START", "PRB_RANGE", "SYMBOLS", "DMRS_CONFIG",
    "LAYERS_ANTENNAS", "MODULATION", "STREAM_MODULATION", "CDM_GROUP", "BPSK_CP_OFDM",
    "DFTS_LAYERS", "DFTS_DATA_IN_DMRS", "DFTS_PRB_COUNT", "COV_GROUP", "GRID_ALIGN",
    "LLR_ALIGN", "PTRS_WAVEFORM", "PTRS_PORT_LAYER", "PTRS_PORT_SHARED", "PTRS_FREQ_DENSITY",
    "PTRS_TIME_DENSITY", "PTRS_RB_OFFSET", "PTRS_RE_OFFSET", "PTRS_RE_SHARED", "PTRS_TAKE",
    "PTRS_PATTERN", "PTRS_ALLOCATION",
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
    PORT_FIELDS = (
        ("enable", 1), ("layer", 2), ("freq_density", 3), ("time_density", 3),
        ("re_offset", 4), ("rb_offset", 3),
    )
    TAKE_FIELDS = (("take", 1), ("port", 2))
    DFTS_FIELDS = (
        ("enable", 1), ("groups", 4), ("samples", 4), ("time_density", 3), ("cover_index", 2),
    )

    def __init__(self, rng):
        for name, width in self.FIELDS:
            setattr(self, name, rng.getrandbits(width))
        self.layers = [{name: rng.getrandbits(width) for name, width in self.LAYER_FIELDS}
                       for _ in range(LAYERS)]
        self.grid_base = [rng.getrandbits(64) for _ in range(ANTENNAS)]
        self.llr_base = [rng.getrandbits(64) for _ in range(STREAMS)]
        self.ring_index = rng.getrandbits(16)
        self.ports = [{name: rng.getrandbits(width) for name, width in self.PORT_FIELDS}
                      for _ in range(PTRS_PORTS)]
        self.takes = [{name: rng.getrandbits(width) for name, width in self.TAKE_FIELDS}
                      for _ in range(LAYERS)]
        self.dfts_ptrs = {name: rng.getrandbits(width) for name, width in self.DFTS_FIELDS}
        self.ptrs_nid = rng.getrandbits(16)

    def clear_ptrs(self):
        """No PT-RS field set; the other bits of the words stay random."""
        for port in self.ports:
            port["enable"] = 0
        for take in self.takes:
            take["take"] = 0
        self.dfts_ptrs["enable"] = 0

    def check_widths(self):
        for name, width in self.FIELDS:
            assert 0 <= getattr(self, name) < (1 << width), name
        for group, fields in ((self.layers, self.LAYER_FIELDS), (self.ports, self.PORT_FIELDS),
                              (self.takes, self.TAKE_FIELDS), ([self.dfts_ptrs], self.DFTS_FIELDS)):
            for entry in group:
                for name, width in fields:
                    assert 0 <= entry[name] < (1 << width), name
        assert 0 <= self.ptrs_nid < (1 << 16)

    def values(self):
        out = [getattr(self, name) for name, _ in self.FIELDS]
        for layer in self.layers:
            out += [layer[name] for name, _ in self.LAYER_FIELDS]
        out += self.grid_base + self.llr_base + [self.ring_index]
        for port in self.ports:
            out += [port[name] for name, _ in self.PORT_FIELDS]
        for take in self.takes:
            out += [take[name] for name, _ in self.TAKE_FIELDS]
        out += [self.dfts_ptrs[name] for name, _ in self.DFTS_FIELDS]
        return out + [self.ptrs_nid]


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


def dmrs_subcarrier(d, k, delta):
    """Subcarrier k of a PRB carries the DMRS of a layer with this Delta."""
    if not 0 <= k < SUBCARRIERS:
        return False
    if d.dmrs_type2:
        return k - delta in (0, 1, 6, 7)
    return (k - delta) % 2 == 0


def ptrs_rules(d):
    """Rules 17 to 27 in code order, each True when broken."""
    ports = [p for p in d.ports if p["enable"]]
    takes = [(i, d.takes[i]) for i in enabled_layers(d) if d.takes[i]["take"]]
    dfts_ptrs = d.dfts_ptrs["enable"]

    def stream_of(port):
        return d.layers[port["layer"]]["stream"]

    def rb_limit(port):
        k = port["freq_density"]
        return d.prb_count % k if d.prb_count % k else k

    pairs = [(a, b) for n, a in enumerate(ports) for b in ports[n + 1:]]
    pattern = (d.dfts_ptrs["groups"], d.dfts_ptrs["samples"])
    return [
        (d.dfts and (ports or takes)) or (not d.dfts and dfts_ptrs),
        any(p["layer"] >= d.num_layers for p in ports),
        any(a["layer"] == b["layer"] for a, b in pairs),
        any(p["freq_density"] not in (2, 4) for p in ports),
        any(p["time_density"] not in (1, 2, 4) for p in ports)
        or (d.dfts and dfts_ptrs and d.dfts_ptrs["time_density"] not in (1, 2)),
        # K is checked by the rule before, so only ports of a valid K are looked at here
        any(p["rb_offset"] >= rb_limit(p) for p in ports if p["freq_density"] in (2, 4)),
        any(not dmrs_subcarrier(d, p["re_offset"], d.layers[p["layer"]]["delta"]) for p in ports),
        any(stream_of(a) == stream_of(b) and a["re_offset"] == b["re_offset"] for a, b in pairs),
        any(not d.ports[t["port"]]["enable"]
            or stream_of(d.ports[t["port"]]) != d.layers[i]["stream"] for i, t in takes),
        d.dfts and dfts_ptrs and pattern not in PTRS_PATTERNS,
        d.dfts and dfts_ptrs and pattern in PTRS_PATTERNS and d.prb_count < PTRS_PATTERNS[pattern],
    ]


def has_ptrs_field(d):
    return (any(p["enable"] for p in d.ports) or any(t["take"] for t in d.takes)
            or d.dfts_ptrs["enable"])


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
    ] + ptrs_rules(d)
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
    error = validate(d)
    ptrs = decode_ptrs(d, starts, width)
    stream_bytes = []
    for stream in range(STREAMS):
        bits = sum(d.layers[i]["qm"] for i in enabled_layers(d)
                   if d.layers[i]["stream"] == stream)
        data_res = d.prb_count * res_per_prb - len(ptrs["own_res"][stream])
        # an invalid descriptor can give more PT-RS REs than REs, and is not compared then
        stream_bytes.append(min(max(0, data_res) * bits, (1 << 24) - 1))
    layer_enable = sum(1 << i for i in enabled_layers(d))
    antenna_enable = sum(1 << a for a in range(ANTENNAS) if a < d.num_antennas)
    stream_enable = sum(1 << s for s in enabled_streams(d))
    return {
        "error": error,
        # a descriptor with a PT-RS field that fails validation leaves the decoded PT-RS
        # fields and byte counts open, because its record carries neither
        "ptrs_checked": int(error == 0 or not has_ptrs_field(d)),
        "ptrs": ptrs,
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


def ptrs_symbols(d, starts, width, time_density):
    """PT-RS symbols by the l_ref procedure as the interface chapter states it."""
    dmrs = {first + k for first in starts for k in range(width)}
    symbols = []
    for l in range(d.symbol_start, d.symbol_start + d.symbol_count):
        if l in dmrs:
            continue
        before = [m for m in dmrs if m < l]
        reference = max(before) if before else d.symbol_start
        if (l - reference) % time_density == 0:
            symbols.append(l)
    return symbols


def mask(symbols):
    return sum(1 << l for l in symbols)


def decode_ptrs(d, starts, width):
    """Decoded PT-RS fields of a descriptor, meaningful when it passes validation."""
    out = {"ptrs": int(not d.dfts and any(p["enable"] for p in d.ports)), "ports": [],
           "symbols": 0, "take": [], "take_port": [], "own_res": [set() for _ in range(STREAMS)]}
    for port in d.ports:
        if not port["enable"] or port["time_density"] not in (1, 2, 4):
            out["ports"].append({"enable": 0, "layer": 0, "stream": 0, "own_layers": 0,
                                 "density4": 0, "re_offset": 0, "rb_offset": 0, "prbs": 0,
                                 "symbols": 0})
            continue
        stream = d.layers[port["layer"]]["stream"]
        prbs = list(range(port["rb_offset"], d.prb_count, max(1, port["freq_density"])))
        symbols = ptrs_symbols(d, starts, width, port["time_density"])
        own_layers = sum(1 << i for i in enabled_layers(d) if d.layers[i]["stream"] == stream)
        out["ports"].append({
            "enable": 1, "layer": port["layer"], "stream": stream, "own_layers": own_layers,
            "density4": int(port["freq_density"] == 4), "re_offset": port["re_offset"],
            "rb_offset": port["rb_offset"] & 3, "prbs": len(prbs), "symbols": mask(symbols),
        })
        out["symbols"] |= mask(symbols)
        if not d.dfts:
            out["own_res"][stream] |= {(l, n, port["re_offset"]) for l in symbols for n in prbs}
    for i in range(LAYERS):
        take = int(i < d.num_layers and d.takes[i]["take"])
        out["take"].append(take)
        out["take_port"].append(d.takes[i]["port"] if take else 0)
    dfts = d.dfts_ptrs
    if d.dfts and dfts["enable"] and dfts["time_density"] in (1, 2):
        out["dfts"] = {"enable": 1, "groups": dfts["groups"], "samples": dfts["samples"] & 7,
                       "cover_index": dfts["cover_index"], "nid": d.ptrs_nid,
                       "symbols": mask(ptrs_symbols(d, starts, width, dfts["time_density"]))}
    else:
        out["dfts"] = {"enable": 0, "groups": 0, "samples": 0, "cover_index": 0, "nid": 0,
                       "symbols": 0}
    return out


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
    ptrs = e["ptrs"]
    out += [e["ptrs_checked"], ptrs["ptrs"]]
    for port in ptrs["ports"]:
        out += [port[name] for name in ("enable", "layer", "stream", "own_layers", "density4",
                                        "re_offset", "rb_offset", "prbs", "symbols")]
    out += [ptrs["symbols"]] + ptrs["take"] + ptrs["take_port"]
    out += [ptrs["dfts"][name] for name in ("enable", "groups", "samples", "cover_index", "nid",
                                            "symbols")]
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
    d.clear_ptrs()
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


# PT-RS on a valid descriptor


def rb_limit(prb_count, k):
    return prb_count % k if prb_count % k else k


def dmrs_subcarriers(d, layer):
    delta = d.layers[layer]["delta"]
    return [k for k in range(SUBCARRIERS) if dmrs_subcarrier(d, k, delta)]


def add_ptrs(rng, d, ports=None, time_density=None, freq_density=None, check=True):
    """Ports on distinct layers of a valid CP-OFDM descriptor, each with a k_ref^RE of its
    own that no other port of its stream uses, and takes of own-stream ports."""
    d.clear_ptrs()
    count = ports if ports is not None else rng.randint(1, d.num_layers)
    layers = rng.sample(range(d.num_layers), min(count, d.num_layers))
    slots = rng.sample(range(PTRS_PORTS), len(layers))
    used = {}
    for slot, layer in zip(slots, layers):
        stream = d.layers[layer]["stream"]
        free = [k for k in dmrs_subcarriers(d, layer) if k not in used.get(stream, set())]
        port = d.ports[slot]
        k = rng.choice((2, 4)) if freq_density is None else freq_density
        port.update(enable=1, layer=layer, freq_density=k,
                    time_density=rng.choice((1, 2, 4)) if time_density is None else time_density,
                    re_offset=rng.choice(free),
                    rb_offset=rng.randint(0, rb_limit(d.prb_count, k) - 1))
        used.setdefault(stream, set()).add(port["re_offset"])
    for i in range(LAYERS):
        own = [slot for slot in slots
               if d.layers[d.ports[slot]["layer"]]["stream"] == d.layers[i]["stream"]]
        if i < d.num_layers and own and rng.random() < 0.8:
            d.takes[i].update(take=1, port=rng.choice(own))
    assert not check or validate(d) == 0
    return d


def add_dfts_ptrs(rng, d, pattern=None):
    """DFT-s-OFDM PT-RS on a valid DFT-s-OFDM descriptor with enough PRBs."""
    d.clear_ptrs()
    fits = [row for row, prbs in PTRS_PATTERNS.items() if d.prb_count >= prbs]
    groups, samples = pattern if pattern is not None else rng.choice(fits)
    d.dfts_ptrs.update(enable=1, groups=groups, samples=samples,
                       time_density=rng.choice((1, 2)), cover_index=rng.getrandbits(2))
    assert validate(d) == 0
    return d


def valid_ptrs_desc(rng, **kwargs):
    d = valid_desc(rng, dfts=0, **kwargs)
    return add_ptrs(rng, d)


def valid_dfts_ptrs_desc(rng, **kwargs):
    while True:
        d = valid_desc(rng, dfts=1, **kwargs)
        if d.dfts:
            d.prb_count = rng.choice([n for n in range(4, MAX_PRBS + 1) if is_smooth(n)])
            d.prb_start = rng.randint(0, CARRIER_PRBS - d.prb_count)
            return add_dfts_ptrs(rng, d)


def _break_ptrs(rng, d, code):
    """Break one PT-RS rule; d must be a valid CP-OFDM descriptor, or a DFT-s-OFDM one for
    the rules of that waveform."""
    if code == ERR["PTRS_WAVEFORM"]:
        if d.dfts:
            if rng.random() < 0.5:
                d.ports[rng.randint(0, PTRS_PORTS - 1)]["enable"] = 1
            else:
                d.takes[0]["take"] = 1
        else:
            d.dfts_ptrs["enable"] = 1
        return
    if code in (ERR["PTRS_PATTERN"], ERR["PTRS_ALLOCATION"]):
        assert d.dfts
        if code == ERR["PTRS_PATTERN"]:
            d.dfts_ptrs["groups"], d.dfts_ptrs["samples"] = rng.choice(
                [(g, n) for g in range(16) for n in range(16) if (g, n) not in PTRS_PATTERNS])
        else:
            row = rng.choice([r for r, prbs in PTRS_PATTERNS.items() if prbs > 1])
            d.dfts_ptrs["groups"], d.dfts_ptrs["samples"] = row
            d.prb_count = rng.randint(1, PTRS_PATTERNS[row] - 1)
        d.dfts_ptrs["enable"] = 1
        return
    if code == ERR["PTRS_TIME_DENSITY"] and d.dfts:
        d.dfts_ptrs["enable"] = 1
        d.dfts_ptrs["time_density"] = rng.choice((0, 3, 4, 5, 6, 7))
        return
    assert not d.dfts
    if not 1 <= d.num_layers <= LAYERS:
        # a lower rule is broken already
        d.ports[0]["enable"] = 1
        return
    if not any(p["enable"] for p in d.ports):
        add_ptrs(rng, d, check=False)
    slots = [n for n in range(PTRS_PORTS) if d.ports[n]["enable"]]
    port = d.ports[rng.choice(slots)]
    if code == ERR["PTRS_PORT_LAYER"]:
        if d.num_layers == LAYERS:
            d.num_layers = rng.randint(1, LAYERS - 1)
            d.num_antennas = max(d.num_antennas, d.num_layers)
            for slot in slots:
                if d.ports[slot]["layer"] < d.num_layers:
                    d.ports[slot]["enable"] = 0
            port = d.ports[slots[0]]
            port["enable"] = 1
            # a port of a layer at or past num_layers keeps its other fields
            port["layer"] = rng.randint(d.num_layers, LAYERS - 1)
            for take in d.takes:
                take["take"] = 0
        else:
            port["layer"] = rng.randint(d.num_layers, LAYERS - 1)
    elif code == ERR["PTRS_PORT_SHARED"]:
        other = d.ports[rng.choice([n for n in range(PTRS_PORTS) if d.ports[n] is not port])]
        other.update(port)
        other["re_offset"] = rng.getrandbits(4)
    elif code == ERR["PTRS_FREQ_DENSITY"]:
        port["freq_density"] = rng.choice((0, 1, 3, 5, 6, 7))
    elif code == ERR["PTRS_TIME_DENSITY"]:
        port["time_density"] = rng.choice((0, 3, 5, 6, 7))
    elif code == ERR["PTRS_RB_OFFSET"]:
        k = port["freq_density"] if port["freq_density"] in (2, 4) else 2
        port["rb_offset"] = rng.randint(rb_limit(d.prb_count, k), 7)
    elif code == ERR["PTRS_RE_OFFSET"]:
        port["re_offset"] = rng.choice([k for k in range(16)
                                        if k not in dmrs_subcarriers(d, port["layer"])])
    elif code == ERR["PTRS_RE_SHARED"]:
        stream = d.layers[port["layer"]]["stream"]
        mates = [i for i in range(d.num_layers)
                 if d.layers[i]["stream"] == stream and i != port["layer"]]
        if not mates:
            # a second layer of the stream, so that two ports can share it
            d.num_layers = max(d.num_layers, 2)
            d.num_antennas = max(d.num_antennas, d.num_layers)
            d.grid_base = [base & ~3 for base in d.grid_base]
            mate = 1 if port["layer"] != 1 else 0
            d.layers[mate].update(stream=stream, qm=d.layers[port["layer"]]["qm"],
                                  cdm_group=d.layers[port["layer"]]["cdm_group"],
                                  delta=d.layers[port["layer"]]["delta"])
            mates = [mate]
        mate = rng.choice(mates)
        for slot in range(PTRS_PORTS):
            if d.ports[slot] is not port and d.ports[slot]["layer"] == mate:
                d.ports[slot]["enable"] = 0
        d.layers[mate]["delta"] = d.layers[port["layer"]]["delta"]
        d.layers[mate]["cdm_group"] = d.layers[port["layer"]]["cdm_group"]
        other = d.ports[rng.choice([n for n in range(PTRS_PORTS) if d.ports[n] is not port])]
        other.update(port)
        other["layer"] = mate
    elif code == ERR["PTRS_TAKE"]:
        i = rng.randint(0, d.num_layers - 1)
        disabled = [n for n in range(PTRS_PORTS) if not d.ports[n]["enable"]]
        foreign = [n for n in slots
                   if d.layers[d.ports[n]["layer"]]["stream"] != d.layers[i]["stream"]]
        choice = foreign if foreign and (not disabled or rng.random() < 0.5) else disabled
        if not choice:
            choice = [slots[0]]
            d.ports[slots[0]]["enable"] = 0
        d.takes[i].update(take=1, port=rng.choice(choice))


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
    elif code >= ERR["PTRS_WAVEFORM"]:
        _break_ptrs(rng, d, code)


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
            d = base_for(rng, code)
            _break(rng, d, code)
            out.append(d)
        for _ in range(4):
            d = base_for(rng, code)
            _break(rng, d, code)
            _break(rng, d, lower_code(rng, d, code))
            out.append(d)

    out += ptrs_vectors(rng)

    # random: valid, broken in places, or fully random fields
    while len(out) < count:
        kind = rng.random()
        if kind < 0.1:
            d = Desc(rng)
        else:
            if kind < 0.3:
                d = valid_ptrs_desc(rng)
            elif kind < 0.38:
                d = valid_dfts_ptrs_desc(rng)
            else:
                d = valid_desc(rng)
            for _ in range(rng.choice([0, 0, 1, 1, 2, 3])):
                _break(rng, d, lower_code(rng, d, len(ERRORS) - 1))
        out.append(d)
    return out


CP_PTRS_CODES = range(ERR["PTRS_PORT_LAYER"], ERR["PTRS_TAKE"] + 1)
DFTS_PTRS_CODES = (ERR["PTRS_PATTERN"], ERR["PTRS_ALLOCATION"])


def compatible(d, code):
    if code in CP_PTRS_CODES and code != ERR["PTRS_TIME_DENSITY"]:
        return not d.dfts
    if code in DFTS_PTRS_CODES:
        return bool(d.dfts)
    return True


def base_for(rng, code):
    """A valid descriptor on which the rule of this code can be broken."""
    if code in DFTS_PTRS_CODES:
        return valid_dfts_ptrs_desc(rng)
    if code in CP_PTRS_CODES:
        if code == ERR["PTRS_TIME_DENSITY"] and rng.random() < 0.3:
            return valid_dfts_ptrs_desc(rng)
        return valid_ptrs_desc(rng)
    if code == ERR["PTRS_WAVEFORM"]:
        return valid_desc(rng) if rng.random() < 0.5 else valid_ptrs_desc(rng)
    return valid_desc(rng)


def lower_code(rng, d, code):
    while True:
        lower = rng.randint(1, code)
        if compatible(d, lower):
            return lower


def with_prbs(rng, d, prbs):
    d.prb_count = prbs
    d.prb_start = rng.randint(0, CARRIER_PRBS - prbs)
    return d


def ptrs_vectors(rng):
    """Directed PT-RS cases: limits of every rule, and valid jobs of each layout."""
    out = []

    # k_ref^RB at and past its limit
    for prbs in (1, 2, 3, 273):
        if prbs > MAX_PRBS:
            continue
        for k in (2, 4):
            for past in (0, 1):
                for _ in range(2):
                    d = add_ptrs(rng, with_prbs(rng, valid_desc(rng, dfts=0), prbs), ports=1,
                                 freq_density=k)
                    port = next(p for p in d.ports if p["enable"])
                    port["rb_offset"] = rb_limit(prbs, k) - 1 + past
                    out.append(d)

    # every k_ref^RE at each Delta of both configuration types
    for type2 in (0, 1):
        for group in range(3 if type2 else 2):
            for k in range(16):
                while True:
                    d = valid_desc(rng, dfts=0)
                    d.dmrs_type2 = type2
                    d.cdm_no_data = rng.randint(group + 1, 3 if type2 else 2)
                    for i in range(LAYERS):
                        d.layers[i].update(cdm_group=group, delta=(2 if type2 else 1) * group)
                    if validate(d) == 0:
                        break
                add_ptrs(rng, d, ports=1)
                next(p for p in d.ports if p["enable"])["re_offset"] = k
                out.append(d)

    # ports on the last layer, at num_layers and above it
    for layers in range(1, LAYERS + 1):
        for layer in range(layers - 1, LAYERS):
            d = valid_desc(rng, dfts=0)
            d.num_layers = layers
            d.num_antennas = rng.randint(layers, ANTENNAS)
            d.grid_base = [base & ~3 for base in d.grid_base]
            qm = rng.choice((2, 4, 6, 8))
            for i in range(LAYERS):
                d.layers[i].update(stream=0, qm=qm, cdm_group=0, delta=0)
            if validate(d) != 0:
                continue
            add_ptrs(rng, d, ports=1)
            next(p for p in d.ports if p["enable"])["layer"] = layer
            out.append(d)

    # one k_ref^RE for two ports, of one stream and of two streams
    for shared_stream in (0, 1):
        for _ in range(6):
            while True:
                d = valid_desc(rng, dfts=0)
                if d.num_antennas < 2:
                    continue
                d.num_layers = rng.randint(2, d.num_antennas)
                qm = rng.choice((2, 4, 6, 8))
                for i in range(LAYERS):
                    d.layers[i].update(stream=0 if shared_stream else i, qm=qm, cdm_group=0,
                                       delta=0)
                if validate(d) == 0:
                    break
            add_ptrs(rng, d, ports=1)
            first = next(p for p in d.ports if p["enable"])
            other = next(p for p in d.ports if not p["enable"])
            other.update(first)
            other["layer"] = rng.choice([i for i in range(d.num_layers) if i != first["layer"]])
            for take in d.takes:
                take["take"] = 0
            out.append(d)

    # takes of a disabled port and of a port of another stream
    for foreign in (0, 1):
        for _ in range(6):
            d = valid_ptrs_desc(rng)
            ports = [n for n in range(PTRS_PORTS) if d.ports[n]["enable"]]
            i = rng.randint(0, d.num_layers - 1)
            if foreign:
                others = [n for n in ports if d.layers[d.ports[n]["layer"]]["stream"]
                          != d.layers[i]["stream"]]
                if not others:
                    continue
                d.takes[i].update(take=1, port=rng.choice(others))
            else:
                disabled = [n for n in range(PTRS_PORTS) if n not in ports]
                if not disabled:
                    continue
                d.takes[i].update(take=1, port=rng.choice(disabled))
            out.append(d)

    # DFT-s-OFDM L at and past its limit
    for time_density in (2, 4):
        d = valid_dfts_ptrs_desc(rng)
        d.dfts_ptrs["time_density"] = time_density
        out.append(d)

    # fields of the other waveform, both ways
    for _ in range(4):
        d = valid_dfts_ptrs_desc(rng)
        d.ports[rng.randint(0, PTRS_PORTS - 1)]["enable"] = 1
        out.append(d)
        d = valid_desc(rng, dfts=1)
        if d.dfts:
            d.takes[0]["take"] = 1
            out.append(d)
        d = valid_ptrs_desc(rng)
        d.dfts_ptrs["enable"] = 1
        out.append(d)

    # every (N_group, N_samp) outside the table, and each row at and below its PRBs
    for groups in range(16):
        for samples in range(16):
            if (groups, samples) not in PTRS_PATTERNS:
                d = valid_dfts_ptrs_desc(rng)
                d.dfts_ptrs.update(groups=groups, samples=samples)
                out.append(d)
    for row, prbs in PTRS_PATTERNS.items():
        for count in (prbs, prbs - 1):
            d = valid_dfts_ptrs_desc(rng)
            d.dfts_ptrs["groups"], d.dfts_ptrs["samples"] = row
            with_prbs(rng, d, count)
            out.append(d)

    # valid jobs: each L on dmrs at 2, 5, 8, 11 and at 2, 11, double symbol, mapping
    # types A and B, and data in dmrs symbols
    layouts = (
        dict(double=0, type_b=0, additional=3, duration=14, pos3=0),
        dict(double=0, type_b=0, additional=1, duration=14, pos3=0),
        dict(double=1, type_b=0),
        dict(double=1, type_b=1),
        dict(double=0, type_b=1),
        dict(double=0, type_b=0),
    )
    for layout in layouts:
        for time_density in (1, 2, 4):
            for _ in range(4):
                d = valid_desc(rng, dfts=0, **layout)
                if rng.random() < 0.5:
                    d.cdm_no_data = 1
                    for i in range(LAYERS):
                        d.layers[i].update(cdm_group=0, delta=0)
                out.append(add_ptrs(rng, d, time_density=time_density))
    for _ in range(40):
        out.append(valid_ptrs_desc(rng))
        out.append(valid_dfts_ptrs_desc(rng))

    # four ports
    while sum(sum(p["enable"] for p in d.ports) == 4 for d in out if validate(d) == 0) < 4:
        d = valid_desc(rng, dfts=0)
        if d.num_layers == LAYERS:
            out.append(add_ptrs(rng, d, ports=LAYERS))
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
    missing += check_ptrs_coverage(descs, results)
    return missing


def check_ptrs_coverage(descs, results):
    missing = []
    pairs = list(zip(descs, results))

    def valid_ptrs(d, r):
        return r["error"] == 0 and r["ptrs"]["ptrs"]

    def seen(name, hits):
        if not any(hits):
            missing.append(name)

    for time_density in (1, 2, 4):
        seen(f"valid PT-RS job with L {time_density}", (valid_ptrs(d, r) and any(p["enable"] and p["time_density"] == time_density
                                      for p in d.ports) for d, r in pairs))
    for k in (2, 4):
        seen(f"valid PT-RS job with K {k}", (valid_ptrs(d, r) and any(p["enable"] and p["freq_density"] == k for p in d.ports)
             for d, r in pairs))
    for starts in ([2, 5, 8, 11], [2, 11]):
        for time_density in (1, 2, 4):
            seen(f"valid PT-RS job with L {time_density} on DMRS at {starts}", (valid_ptrs(d, r) and positions(d) == starts and not d.double_symbol
                 and any(p["enable"] and p["time_density"] == time_density for p in d.ports)
                 for d, r in pairs))
    seen("valid PT-RS job with double-symbol DMRS", (valid_ptrs(d, r) and d.double_symbol for d, r in pairs))
    for type_b in (0, 1):
        seen(f"valid PT-RS job of mapping type {'AB'[type_b]}", (valid_ptrs(d, r) and d.mapping_type_b == type_b for d, r in pairs))
    seen("valid PT-RS job with data in DMRS symbols", (valid_ptrs(d, r) and dmrs_data_res(d) > 0 for d, r in pairs))
    seen("valid PT-RS job of four ports", (valid_ptrs(d, r) and sum(p["enable"] for p in d.ports) == 4 for d, r in pairs))
    seen("valid PT-RS job with a symbol before the first DMRS symbol", (valid_ptrs(d, r) and r["ptrs"]["symbols"] & ((1 << positions(d)[0]) - 1)
         for d, r in pairs))
    seen("valid PT-RS job whose streams differ in their byte counts", (valid_ptrs(d, r) and len({r["stream_bytes"][st] / sum(
             d.layers[i]["qm"] for i in enabled_layers(d) if d.layers[i]["stream"] == st)
             for st in enabled_streams(d)}) > 1 for d, r in pairs))
    seen("valid DFT-s-OFDM PT-RS job", (r["error"] == 0 and r["ptrs"]["dfts"]["enable"]
         for d, r in pairs))

    for prbs in (1, 2, 3, 273):
        if prbs > MAX_PRBS:
            continue
        for k in (2, 4):
            limit = rb_limit(prbs, k)
            for offset, code in ((limit - 1, 0), (limit, ERR["PTRS_RB_OFFSET"])):
                seen(f"k_ref^RB {offset} at N_RB {prbs}, K {k}, code {code}", (r["error"] == code and d.prb_count == prbs and d.ports[n]["enable"]
                     and d.ports[n]["freq_density"] == k and d.ports[n]["rb_offset"] == offset
                     for d, r in pairs for n in range(PTRS_PORTS)))
    for type2 in (0, 1):
        for delta in ((0, 2, 4) if type2 else (0, 1)):
            for k in range(16):
                code = 0 if k in [j for j in range(SUBCARRIERS)
                                  if (j - delta in (0, 1, 6, 7) if type2
                                      else (j - delta) % 2 == 0)] else ERR["PTRS_RE_OFFSET"]
                seen(f"k_ref^RE {k} at type {type2 + 1} Delta {delta}, code {code}", (r["error"] == code and d.dmrs_type2 == type2 and d.ports[n]["enable"]
                     and d.ports[n]["re_offset"] == k
                     and d.layers[d.ports[n]["layer"]]["delta"] == delta
                     for d, r in pairs for n in range(PTRS_PORTS)))
    for layers in range(1, LAYERS):
        seen(f"port on layer num_layers with {layers} layers", (r["error"] == ERR["PTRS_PORT_LAYER"] and d.num_layers == layers
             and any(p["enable"] and p["layer"] == layers for p in d.ports) for d, r in pairs))
        seen(f"port on the last of {layers} layers", (r["error"] == 0 and d.num_layers == layers
             and any(p["enable"] and p["layer"] == layers - 1 for p in d.ports)
             for d, r in pairs))

    def shared_re(d, same_stream):
        ports = [p for p in d.ports if p["enable"]]
        return any(a["re_offset"] == b["re_offset"] and a["layer"] != b["layer"]
                   and (d.layers[a["layer"]]["stream"] == d.layers[b["layer"]]["stream"])
                   == same_stream for n, a in enumerate(ports) for b in ports[n + 1:])

    seen("one k_ref^RE in two streams, valid", (r["error"] == 0 and shared_re(d, False)
         for d, r in pairs))
    seen("one k_ref^RE in one stream", (r["error"] == ERR["PTRS_RE_SHARED"] and shared_re(d, True)
         for d, r in pairs))
    seen("take of a disabled port", (r["error"] == ERR["PTRS_TAKE"] and any(
        d.takes[i]["take"] and not d.ports[d.takes[i]["port"]]["enable"]
        for i in enabled_layers(d)) for d, r in pairs))
    seen("take of a port of another stream", (r["error"] == ERR["PTRS_TAKE"] and any(
        d.takes[i]["take"] and d.ports[d.takes[i]["port"]]["enable"]
        and d.layers[d.ports[d.takes[i]["port"]]["layer"]]["stream"] != d.layers[i]["stream"]
        for i in enabled_layers(d)) for d, r in pairs))
    seen("CP-OFDM port in a DFT-s-OFDM job", (r["error"] == ERR["PTRS_WAVEFORM"] and d.dfts
         and any(p["enable"] for p in d.ports) for d, r in pairs))
    seen("take in a DFT-s-OFDM job", (r["error"] == ERR["PTRS_WAVEFORM"] and d.dfts
         and not any(p["enable"] for p in d.ports) for d, r in pairs))
    seen("DFT-s-OFDM PT-RS in a CP-OFDM job", (r["error"] == ERR["PTRS_WAVEFORM"] and not d.dfts
         for d, r in pairs))
    seen("DFT-s-OFDM L of 4", (r["error"] == ERR["PTRS_TIME_DENSITY"] and d.dfts
         and d.dfts_ptrs["time_density"] == 4 for d, r in pairs))
    for groups in range(16):
        for samples in range(16):
            if (groups, samples) in PTRS_PATTERNS:
                continue
            seen(f"pattern ({groups}, {samples})", (r["error"] == ERR["PTRS_PATTERN"] and d.dfts_ptrs["groups"] == groups
                 and d.dfts_ptrs["samples"] == samples for d, r in pairs))
    for row, prbs in PTRS_PATTERNS.items():
        for count, code in ((prbs, 0),
                            (prbs - 1, ERR["PTRS_ALLOCATION"] if prbs > 1 else ERR["PRB_RANGE"])):
            seen(f"pattern {row} on {count} PRBs, code {code}", (r["error"] == code and d.dfts and d.dfts_ptrs["enable"]
                 and (d.dfts_ptrs["groups"], d.dfts_ptrs["samples"]) == row
                 and d.prb_count == count for d, r in pairs))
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
