"""Descriptor and completion record layouts, decode and validation."""

from dataclasses import dataclass, field
from typing import List

import dmrs

DESC_BYTES = 256
RECORD_BYTES = 64
MAX_LAYERS = 4
MAX_ANTENNAS = 4
MAX_STREAMS = 4
CARRIER_PRBS = 273
MAX_CARRIER_START = 2199
SLOTS_PER_FRAME = 20

STATUS_OK = 0
STATUS_INVALID = 1
STATUS_ABORTED = 2
STATUS_BUS_ERROR = 3

ERR_NONE = 0
ERR_SLOT_NUMBER = 1
ERR_CARRIER_START = 2
ERR_PRB_RANGE = 3
ERR_SYMBOLS = 4
ERR_DMRS_CONFIG = 5
ERR_LAYERS_ANTENNAS = 6
ERR_MODULATION = 7
ERR_STREAM_MODULATION = 8
ERR_CDM_GROUP = 9
ERR_BPSK_CP_OFDM = 10
ERR_DFTS_LAYERS = 11
ERR_DFTS_DATA_IN_DMRS = 12
ERR_DFTS_PRB_COUNT = 13
ERR_COV_GROUP = 14
ERR_GRID_ALIGN = 15
ERR_LLR_ALIGN = 16
ERR_PTRS_WAVEFORM = 17
ERR_PTRS_PORT_LAYER = 18
ERR_PTRS_PORT_SHARED = 19
ERR_PTRS_FREQ_DENSITY = 20
ERR_PTRS_TIME_DENSITY = 21
ERR_PTRS_RB_OFFSET = 22
ERR_PTRS_RE_OFFSET = 23
ERR_PTRS_RE_SHARED = 24
ERR_PTRS_TAKE = 25
ERR_PTRS_PATTERN = 26
ERR_PTRS_ALLOCATION = 27

MAX_PTRS_PORTS = 4
PTRS_FREQ_DENSITIES = (2, 4)
PTRS_TIME_DENSITIES = (1, 2, 4)
PTRS_DFTS_TIME_DENSITIES = (1, 2)
# group pattern rows (N_group, N_samp) and the PRBs each needs
PTRS_DFTS_PATTERNS = {(2, 2): 1, (2, 4): 1, (4, 2): 1, (4, 4): 2, (8, 4): 4}

# bit fields from bit 0 upwards, as laid out in desc_t and record_t of ckd_pkg
_LAYER_FIELDS = [
    ("stream", 2), (None, 2), ("qm", 4), ("cdm_group", 2), ("delta", 3), (None, 3),
    ("wf_neg", 1), ("wt_neg", 1), ("nscid", 1), (None, 13), ("nid0", 16), ("nid1", 16),
]

_PTRS_PORT_FIELDS = [
    ("enable", 1), ("layer", 2), (None, 1), ("freq_density", 3), (None, 1),
    ("time_density", 3), (None, 1), ("re_offset", 4), ("rb_offset", 3), (None, 13),
]

_PTRS_TAKE_FIELDS = [("take", 1), ("port", 2), (None, 1)]

_PTRS_DFTS_FIELDS = [
    ("enable", 1), (None, 3), ("groups", 4), ("samples", 4), ("time_density", 3), (None, 1),
    ("cover_index", 2), (None, 14),
]

_DESC_FIELDS = [
    ("tag", 32),
    ("slot_seq", 16), ("slot_number", 5), (None, 3), ("end_of_slot", 1), ("irq", 1), (None, 6),
    ("carrier_start", 12), (None, 4), ("prb_start", 9), (None, 7),
    ("prb_count", 9), (None, 7), ("symbol_start", 4), (None, 4), ("symbol_count", 4),
    ("mapping_type_b", 1), (None, 3),
    ("dmrs_type2", 1), ("double_symbol", 1), ("additional_positions", 2), ("typea_pos3", 1),
    ("cdm_no_data", 2), ("cdm_scramble_en", 1), (None, 8), ("dmrs_scale", 16),
    ("num_layers", 3), (None, 1), ("num_antennas", 3), (None, 1), ("dfts", 1),
    ("cov_group_log2", 3), (None, 1), ("fir_bank", 1), (None, 18),
    ("diag_load", 32),
    (None, 32),
    ("layers", 64 * MAX_LAYERS),
    ("grid_base", 64 * MAX_ANTENNAS),
    ("symbol_stride", 32), ("seq_stride", 32), ("seq_base", 64),
    ("llr_base", 64 * MAX_STREAMS),
    ("ptrs_port", 32 * MAX_PTRS_PORTS),
    ("ptrs_take", 4 * MAX_LAYERS), (None, 16),
    ("ptrs_dfts", 32),
    ("ptrs_nid", 16), (None, 16),
    (None, 21 * 32),
]

_RECORD_FIELDS = [
    ("tag", 32), ("status", 4), (None, 4), ("error", 8), ("ring_index", 16),
    ("slot_seq", 16), ("end_of_slot", 1), (None, 15), ("job_cycles", 32),
    ("llr_bytes", 32 * MAX_STREAMS), ("report", 64 * MAX_LAYERS),
]


def _offsets(fields):
    table = {}
    position = 0
    for name, width in fields:
        if name is not None:
            table[name] = (position, width)
        position += width
    return table, position


_DESC_MAP, _DESC_BITS = _offsets(_DESC_FIELDS)
_LAYER_MAP, _LAYER_BITS = _offsets(_LAYER_FIELDS)
_RECORD_MAP, _RECORD_BITS = _offsets(_RECORD_FIELDS)
_PTRS_PORT_MAP, _PTRS_PORT_BITS = _offsets(_PTRS_PORT_FIELDS)
_PTRS_TAKE_MAP, _PTRS_TAKE_BITS = _offsets(_PTRS_TAKE_FIELDS)
_PTRS_DFTS_MAP, _PTRS_DFTS_BITS = _offsets(_PTRS_DFTS_FIELDS)
assert _DESC_BITS == 8 * DESC_BYTES
assert _LAYER_BITS == 64
assert _PTRS_PORT_BITS == 32 and _PTRS_TAKE_BITS == 4 and _PTRS_DFTS_BITS == 32
assert _RECORD_BITS == 8 * RECORD_BYTES


@dataclass
class Layer:
    stream: int = 0
    qm: int = 2
    cdm_group: int = 0
    delta: int = 0
    wf_neg: int = 0
    wt_neg: int = 0
    nscid: int = 0
    nid0: int = 0
    nid1: int = 0


@dataclass
class PtrsPort:
    enable: int = 0
    layer: int = 0
    freq_density: int = 0
    time_density: int = 0
    re_offset: int = 0
    rb_offset: int = 0


@dataclass
class PtrsTake:
    take: int = 0
    port: int = 0


@dataclass
class PtrsDfts:
    enable: int = 0
    groups: int = 0
    samples: int = 0
    time_density: int = 0
    cover_index: int = 0


@dataclass
class Job:
    tag: int = 0
    slot_seq: int = 0
    slot_number: int = 0
    end_of_slot: int = 0
    irq: int = 0
    carrier_start: int = 0
    prb_start: int = 0
    prb_count: int = 1
    symbol_start: int = 0
    symbol_count: int = 14
    mapping_type_b: int = 0
    dmrs_type2: int = 0
    double_symbol: int = 0
    additional_positions: int = 0
    typea_pos3: int = 0
    cdm_no_data: int = 2
    cdm_scramble_en: int = 0
    dmrs_scale: int = 0x5A82
    num_layers: int = 1
    num_antennas: int = 1
    dfts: int = 0
    cov_group_log2: int = 0
    fir_bank: int = 0
    diag_load: int = 0
    layers: List[Layer] = field(default_factory=lambda: [Layer() for _ in range(MAX_LAYERS)])
    grid_base: List[int] = field(default_factory=lambda: [0] * MAX_ANTENNAS)
    symbol_stride: int = 0
    seq_stride: int = 0
    seq_base: int = 0
    llr_base: List[int] = field(default_factory=lambda: [0] * MAX_STREAMS)
    ptrs_port: List[PtrsPort] = field(
        default_factory=lambda: [PtrsPort() for _ in range(MAX_PTRS_PORTS)])
    ptrs_take: List[PtrsTake] = field(
        default_factory=lambda: [PtrsTake() for _ in range(MAX_LAYERS)])
    ptrs_dfts: PtrsDfts = field(default_factory=PtrsDfts)
    ptrs_nid: int = 0

    def active_layers(self):
        return self.layers[:self.num_layers]

    def ptrs_ports(self):
        """Indices of the enabled CP-OFDM PT-RS ports."""
        return [p for p, port in enumerate(self.ptrs_port) if port.enable]

    def has_ptrs(self):
        return not self.dfts and bool(self.ptrs_ports())

    def port_stream(self, port):
        return self.layers[self.ptrs_port[port].layer].stream

    def take_port(self, layer):
        """Port whose CPE the layer removes, or None."""
        entry = self.ptrs_take[layer]
        return entry.port if entry.take else None

    def streams(self):
        return sorted({lay.stream for lay in self.active_layers()})


def _put(value, table, name, fieldvalue):
    offset, width = table[name]
    assert 0 <= fieldvalue < (1 << width), (name, fieldvalue)
    return value | (fieldvalue << offset)


def _get(value, table, name):
    offset, width = table[name]
    return (value >> offset) & ((1 << width) - 1)


# descriptor fields that hold one struct per entry: layout, entry type and entry width
_GROUPS = {
    "layers": (_LAYER_FIELDS, _LAYER_MAP, Layer, 64),
    "ptrs_port": (_PTRS_PORT_FIELDS, _PTRS_PORT_MAP, PtrsPort, 32),
    "ptrs_take": (_PTRS_TAKE_FIELDS, _PTRS_TAKE_MAP, PtrsTake, 4),
    "ptrs_dfts": (_PTRS_DFTS_FIELDS, _PTRS_DFTS_MAP, PtrsDfts, 32),
}
_WIDE = ("grid_base", "llr_base")


def group_used_bits(name):
    """Bits of one entry of a grouped field that carry a field."""
    fields, table, _, _ = _GROUPS[name]
    used = 0
    for offset, width in table.values():
        used |= ((1 << width) - 1) << offset
    return used


def _pack_entry(name, entry):
    fields, table, _, _ = _GROUPS[name]
    word = 0
    for field_name, _ in fields:
        if field_name is not None:
            word = _put(word, table, field_name, int(getattr(entry, field_name)))
    return word


def _unpack_entry(name, word):
    fields, table, kind, _ = _GROUPS[name]
    entry = kind()
    for field_name, _ in fields:
        if field_name is not None:
            setattr(entry, field_name, _get(word, table, field_name))
    return entry


def pack(job):
    """Descriptor as 256 little-endian bytes."""
    value = 0
    for name, _ in _DESC_FIELDS:
        if name is None or name in _GROUPS or name in _WIDE:
            continue
        value = _put(value, _DESC_MAP, name, int(getattr(job, name)))
    for name, (_, _, _, width) in _GROUPS.items():
        entries = getattr(job, name)
        if not isinstance(entries, list):
            entries = [entries]
        bits = 0
        for index, entry in enumerate(entries):
            bits |= _pack_entry(name, entry) << (width * index)
        value = _put(value, _DESC_MAP, name, bits)
    value = _put(value, _DESC_MAP, "grid_base",
                 sum(int(b) << (64 * i) for i, b in enumerate(job.grid_base)))
    value = _put(value, _DESC_MAP, "llr_base",
                 sum(int(b) << (64 * i) for i, b in enumerate(job.llr_base)))
    return value.to_bytes(DESC_BYTES, "little")


def unpack(data):
    value = int.from_bytes(bytes(data[:DESC_BYTES]), "little")
    job = Job()
    for name, _ in _DESC_FIELDS:
        if name is None or name in _GROUPS or name in _WIDE:
            continue
        setattr(job, name, _get(value, _DESC_MAP, name))
    for name, (_, _, _, width) in _GROUPS.items():
        bits = _get(value, _DESC_MAP, name)
        count = _DESC_MAP[name][1] // width
        entries = [_unpack_entry(name, (bits >> (width * i)) & ((1 << width) - 1))
                   for i in range(count)]
        setattr(job, name, entries if isinstance(getattr(job, name), list) else entries[0])
    grid = _get(value, _DESC_MAP, "grid_base")
    job.grid_base = [(grid >> (64 * i)) & ((1 << 64) - 1) for i in range(MAX_ANTENNAS)]
    llr = _get(value, _DESC_MAP, "llr_base")
    job.llr_base = [(llr >> (64 * i)) & ((1 << 64) - 1) for i in range(MAX_STREAMS)]
    return job


def pack_record(record):
    value = 0
    for name in ("tag", "status", "error", "ring_index", "slot_seq", "end_of_slot", "job_cycles"):
        value = _put(value, _RECORD_MAP, name, int(record.get(name, 0)))
    value = _put(value, _RECORD_MAP, "llr_bytes",
                 sum(int(b) << (32 * i) for i, b in enumerate(record["bytes"])))
    report = 0
    for index in range(MAX_LAYERS):
        parts = [record[key][index] & 0xFFFF for key in ("sinr", "rsrp", "timing", "cfo")]
        report |= sum(p << (16 * j) for j, p in enumerate(parts)) << (64 * index)
    value = _put(value, _RECORD_MAP, "report", report)
    return value.to_bytes(RECORD_BYTES, "little")



def _signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def unpack_record(data):
    value = int.from_bytes(bytes(data[:RECORD_BYTES]), "little")
    record = {name: _get(value, _RECORD_MAP, name)
              for name in ("tag", "status", "error", "ring_index", "slot_seq", "end_of_slot",
                           "job_cycles")}
    counts = _get(value, _RECORD_MAP, "llr_bytes")
    record["bytes"] = [(counts >> (32 * i)) & 0xFFFFFFFF for i in range(MAX_STREAMS)]
    report = _get(value, _RECORD_MAP, "report")
    for j, key in enumerate(("sinr", "rsrp", "timing", "cfo")):
        record[key] = [_signed16((report >> (64 * index + 16 * j)) & 0xFFFF)
                       for index in range(MAX_LAYERS)]
    return record

def is_dft_size(prbs):
    n = prbs
    for factor in (2, 3, 5):
        while n > 1 and n % factor == 0:
            n //= factor
    return prbs >= 1 and n == 1


VALID_QM = (1, 2, 4, 6, 8)


def positions(job):
    return dmrs.dmrs_positions(job.mapping_type_b, job.symbol_start, job.symbol_count,
                               job.double_symbol, job.additional_positions, job.typea_pos3)


def has_data_re(job):
    """The allocation keeps a symbol without DMRS or a CDM group with data."""
    groups = 3 if job.dmrs_type2 else 2
    if job.cdm_no_data < groups:
        return True
    width = 2 if job.double_symbol else 1
    dmrs_symbols = {first + i for first in positions(job) for i in range(width)}
    return any(l not in dmrs_symbols
               for l in range(job.symbol_start, job.symbol_start + job.symbol_count))


def validate(job):
    """Lowest failing error code, or ERR_NONE."""
    layers = job.active_layers()
    if job.slot_number >= SLOTS_PER_FRAME:
        return ERR_SLOT_NUMBER
    if job.carrier_start > MAX_CARRIER_START:
        return ERR_CARRIER_START
    if job.prb_count == 0 or job.prb_start + job.prb_count > CARRIER_PRBS:
        return ERR_PRB_RANGE
    if job.symbol_count == 0 or job.symbol_start + job.symbol_count > dmrs.SYMBOLS_PER_SLOT:
        return ERR_SYMBOLS
    if positions(job) is None or not has_data_re(job):
        return ERR_DMRS_CONFIG
    if not (1 <= job.num_layers <= MAX_LAYERS and 1 <= job.num_antennas <= MAX_ANTENNAS
            and job.num_layers <= job.num_antennas):
        return ERR_LAYERS_ANTENNAS
    if any(lay.qm not in VALID_QM for lay in layers):
        return ERR_MODULATION
    for a in layers:
        for b in layers:
            if a.stream == b.stream and a.qm != b.qm:
                return ERR_STREAM_MODULATION
    groups = 3 if job.dmrs_type2 else 2
    for lay in layers:
        expected_delta = 2 * lay.cdm_group if job.dmrs_type2 else lay.cdm_group
        if lay.cdm_group >= groups or lay.delta != expected_delta \
                or lay.cdm_group >= job.cdm_no_data or job.cdm_no_data > groups \
                or job.cdm_no_data == 0:
            return ERR_CDM_GROUP
    if not job.dfts and any(lay.qm == 1 for lay in layers):
        return ERR_BPSK_CP_OFDM
    if job.dfts and job.num_layers != 1:
        return ERR_DFTS_LAYERS
    if job.dfts and (job.dmrs_type2 or job.cdm_no_data != 2):
        return ERR_DFTS_DATA_IN_DMRS
    if job.dfts and not is_dft_size(job.prb_count):
        return ERR_DFTS_PRB_COUNT
    if job.cov_group_log2 > 4:
        return ERR_COV_GROUP
    if any(job.grid_base[a] % 4 for a in range(job.num_antennas)) or job.symbol_stride % 4 \
            or (job.dfts and (job.seq_base % 4 or job.seq_stride % 4)):
        return ERR_GRID_ALIGN
    if any(job.llr_base[s] % 32 for s in job.streams()):
        return ERR_LLR_ALIGN
    return validate_ptrs(job)


def is_dmrs_subcarrier(job, lay, k):
    """k (0 to 11) is a DMRS subcarrier of the layer within its PRB."""
    if not 0 <= k < 12:
        return False
    if job.dmrs_type2:
        return k - lay.delta in (0, 1, 6, 7)
    return (k - lay.delta) % 2 == 0


def validate_ptrs(job):
    ports = [job.ptrs_port[p] for p in job.ptrs_ports()]
    takes = [job.ptrs_take[i] for i in range(job.num_layers) if job.ptrs_take[i].take]
    dfts = job.ptrs_dfts
    if (job.dfts and (ports or takes)) or (not job.dfts and dfts.enable):
        return ERR_PTRS_WAVEFORM
    if any(port.layer >= job.num_layers for port in ports):
        return ERR_PTRS_PORT_LAYER
    if len({port.layer for port in ports}) != len(ports):
        return ERR_PTRS_PORT_SHARED
    if any(port.freq_density not in PTRS_FREQ_DENSITIES for port in ports):
        return ERR_PTRS_FREQ_DENSITY
    if any(port.time_density not in PTRS_TIME_DENSITIES for port in ports) \
            or (job.dfts and dfts.enable and dfts.time_density not in PTRS_DFTS_TIME_DENSITIES):
        return ERR_PTRS_TIME_DENSITY
    for port in ports:
        rest = job.prb_count % port.freq_density
        if port.rb_offset >= (rest if rest else port.freq_density):
            return ERR_PTRS_RB_OFFSET
    if any(not is_dmrs_subcarrier(job, job.layers[port.layer], port.re_offset) for port in ports):
        return ERR_PTRS_RE_OFFSET
    seen = set()
    for port in ports:
        key = (job.layers[port.layer].stream, port.re_offset)
        if key in seen:
            return ERR_PTRS_RE_SHARED
        seen.add(key)
    for index in range(job.num_layers):
        entry = job.ptrs_take[index]
        if not entry.take:
            continue
        port = job.ptrs_port[entry.port]
        if not port.enable or job.layers[port.layer].stream != job.layers[index].stream:
            return ERR_PTRS_TAKE
    if job.dfts and dfts.enable:
        pattern = (dfts.groups, dfts.samples)
        if pattern not in PTRS_DFTS_PATTERNS:
            return ERR_PTRS_PATTERN
        if job.prb_count < PTRS_DFTS_PATTERNS[pattern]:
            return ERR_PTRS_ALLOCATION
    return ERR_NONE
