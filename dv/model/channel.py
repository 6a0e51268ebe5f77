"""Transmit side and tapped-delay-line channel for the test grids."""

from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np

import dmrs
import layout

SUBCARRIER_SPACING = 30e3
SYMBOL_TIME = 0.5e-3 / dmrs.SYMBOLS_PER_SLOT


def modulate(bits, qm, start_index=0):
    """Gray mapping of TS 38.211 section 5.1; bits has a multiple of qm entries."""
    b = 1 - 2 * np.asarray(bits, dtype=np.float64).reshape(-1, qm)
    if qm == 1:
        i = np.arange(len(b)) + start_index
        return np.exp(1j * np.pi / 2 * (i % 2)) * (b[:, 0] + 1j * b[:, 0]) / np.sqrt(2)
    if qm == 2:
        return (b[:, 0] + 1j * b[:, 1]) / np.sqrt(2)
    if qm == 4:
        return (b[:, 0] * (2 - b[:, 2]) + 1j * b[:, 1] * (2 - b[:, 3])) / np.sqrt(10)
    if qm == 6:
        re = b[:, 0] * (4 - b[:, 2] * (2 - b[:, 4]))
        im = b[:, 1] * (4 - b[:, 3] * (2 - b[:, 5]))
        return (re + 1j * im) / np.sqrt(42)
    if qm == 8:
        re = b[:, 0] * (8 - b[:, 2] * (4 - b[:, 4] * (2 - b[:, 6])))
        im = b[:, 1] * (8 - b[:, 3] * (4 - b[:, 5] * (2 - b[:, 7])))
        return (re + 1j * im) / np.sqrt(170)
    raise ValueError(qm)


@dataclass
class ChannelConfig:
    snr_db: Optional[float] = None
    delays_ns: List[float] = field(default_factory=lambda: [0.0])
    powers_db: List[float] = field(default_factory=lambda: [0.0])
    timing_ns: List[float] = field(default_factory=lambda: [0.0] * 4)
    cfo_hz: List[float] = field(default_factory=lambda: [0.0] * 4)
    amplitude: float = 2048.0
    grid: str = "signal"
    interference_db: Optional[float] = None
    phase: Optional[dict] = None

    @staticmethod
    def from_dict(d):
        cfg = ChannelConfig()
        for key, value in d.items():
            if not hasattr(cfg, key):
                raise KeyError(f"unknown channel key {key}")
            setattr(cfg, key, value)
        for key in ("timing_ns", "cfo_hz"):
            value = getattr(cfg, key)
            if not isinstance(value, list):
                setattr(cfg, key, [float(value)] * 4)
        return cfg


def dmrs_amplitude(job):
    """DMRS amplitude relative to data; the descriptor holds the inverse in Q1.15."""
    return 2 ** 15 / job.dmrs_scale if job.dmrs_scale else 0.0


SEQUENCE_ONE = 2 ** 14


def low_papr_sequence(length, index):
    """Zadoff-Chu based sequence of TS 38.211 section 5.2.2.1 (u = index mod 30, v = 0).

    Lengths below 36 use a seeded unit-modulus QPSK sequence instead, since the block
    takes whatever sequence firmware writes.
    """
    if length < 36:
        rng = np.random.default_rng(index)
        return np.exp(1j * np.pi / 4 * (2 * rng.integers(0, 4, length) + 1))
    nzc = max(p for p in range(2, length) if all(p % d for d in range(2, int(p ** 0.5) + 1)))
    u = index % 30
    qbar = nzc * (u + 1) / 31
    q = int(np.floor(qbar + 0.5))
    m = np.arange(nzc)
    x = np.exp(-1j * np.pi * q * m * (m + 1) / nzc)
    return x[np.arange(length) % nzc]


def sequence_image(job, count, index):
    """16-bit I and Q sequence values of each DMRS symbol, 2^14 * sqrt(2) for magnitude 1."""
    length = 6 * job.prb_count
    images = []
    for symbol in range(count):
        r = low_papr_sequence(length, index + symbol) * SEQUENCE_ONE * np.sqrt(2)
        values = np.empty(2 * length, dtype=np.int64)
        values[0::2] = np.round(r.real)
        values[1::2] = np.round(r.imag)
        images.append(values)
    return images


def sequence_values(images):
    return [(v[0::2] + 1j * v[1::2]) / SEQUENCE_ONE for v in images]


def transmit(job, rng, sequences=None):
    """Layer grids x[layer][symbol] over the carrier, and the data bits of each layer."""
    lay = layout.build(job)
    carrier = 12 * 273
    grids = np.zeros((job.num_layers, dmrs.SYMBOLS_PER_SLOT, carrier), dtype=np.complex128)
    bits = []
    beta = dmrs_amplitude(job)
    for index, layer in enumerate(job.active_layers()):
        layer_bits = []
        count = 0
        for sym in lay.symbols:
            if sym.data:
                ks = layout.stream_data_subcarriers(job, lay, sym, layer.stream)
                b = rng.integers(0, 2, size=len(ks) * layer.qm, dtype=np.uint8)
                d = modulate(b, layer.qm, count)
                if job.dfts:
                    d = np.fft.fft(d) / np.sqrt(len(d))
                grids[index, sym.index, ks] = d
                count += len(ks)
                layer_bits.append(b)
            if sym.dmrs:
                ks, neg_i, neg_q = dmrs.layer_pilots(job, index, sym.index, sym.second)
                if job.dfts:
                    number = [s.index for s in lay.dmrs_symbols()].index(sym.index)
                    grids[index, sym.index, ks] = beta * sequences[number] / np.sqrt(2)
                else:
                    grids[index, sym.index, ks] = beta * ((1 - 2.0 * neg_i)
                                                          + 1j * (1 - 2.0 * neg_q)) / np.sqrt(2)
        bits.append(np.concatenate(layer_bits) if layer_bits else np.zeros(0, dtype=np.uint8))
    insert_ptrs(job, lay, grids)
    return grids, bits


def insert_ptrs(job, lay, grids):
    """PT-RS of every CP-OFDM port on its layer, at the power of a unit-power QPSK symbol."""
    for port, symbols in lay.ptrs_symbols.items():
        ks = layout.ptrs_subcarriers(job, port)
        layer = job.ptrs_port[port].layer
        neg_i, neg_q = dmrs.ptrs_reference(job, layer, lay.positions[0], ks)
        value = ((1 - 2.0 * neg_i) + 1j * (1 - 2.0 * neg_q)) / np.sqrt(2)
        for l in symbols:
            grids[layer, l, ks] = value


def phase_noise(cfg, job, rng):
    """Common phase error in radians per layer and symbol, one draw per stream."""
    out = np.zeros((job.num_layers, dmrs.SYMBOLS_PER_SLOT))
    if not cfg.phase:
        return out
    kind = cfg.phase["kind"]
    symbols = np.arange(dmrs.SYMBOLS_PER_SLOT)
    per_stream = {}
    for stream in job.streams():
        if kind == "uniform":
            limit = cfg.phase["max_rad"]
            per_stream[stream] = rng.uniform(-limit, limit, dmrs.SYMBOLS_PER_SLOT)
        elif kind == "drift":
            per_stream[stream] = cfg.phase["rad_per_symbol"] * symbols
        else:
            raise ValueError(f"unknown phase kind {kind}")
    for index, layer in enumerate(job.active_layers()):
        out[index] = per_stream[layer.stream]
    return out


def channel_response(cfg, job, rng):
    """H[antenna, layer, subcarrier] for the carrier, and the per-layer phase per symbol."""
    carrier = 12 * 273
    k = np.arange(carrier)
    delays = np.asarray(cfg.delays_ns, dtype=np.float64) * 1e-9
    powers = 10 ** (np.asarray(cfg.powers_db, dtype=np.float64) / 10)
    powers = powers / powers.sum()
    h = np.zeros((job.num_antennas, job.num_layers, carrier), dtype=np.complex128)
    for a in range(job.num_antennas):
        for l in range(job.num_layers):
            gains = np.sqrt(powers / 2) * (rng.standard_normal(len(delays))
                                           + 1j * rng.standard_normal(len(delays)))
            tau = delays + cfg.timing_ns[l] * 1e-9
            h[a, l] = (gains[:, None] * np.exp(-2j * np.pi * SUBCARRIER_SPACING * np.outer(tau, k))
                       ).sum(axis=0)
    phase = np.zeros((job.num_layers, dmrs.SYMBOLS_PER_SLOT), dtype=np.complex128)
    for l in range(job.num_layers):
        epsilon = cfg.cfo_hz[l] / SUBCARRIER_SPACING
        # mean of the phase ramp over the useful part of the symbol
        average = np.sinc(epsilon) * np.exp(1j * np.pi * epsilon)
        start = np.arange(dmrs.SYMBOLS_PER_SLOT) * SYMBOL_TIME
        phase[l] = average * np.exp(2j * np.pi * cfg.cfo_hz[l] * start)
    return h, phase


def receive(job, cfg, seed, sequences=None):
    """Complex received grid y[antenna, symbol, subcarrier] scaled to grid units, and the bits."""
    rng = np.random.default_rng(seed)
    x, bits = transmit(job, rng, sequences)
    h, phase = channel_response(cfg, job, rng)
    if cfg.phase:
        phase = phase * np.exp(1j * phase_noise(cfg, job, rng))
    y = np.einsum("alk,lsk->ask", h, x * phase[:, :, None])
    if cfg.snr_db is not None:
        sigma = np.sqrt(10 ** (-cfg.snr_db / 10) / 2)
        y = y + sigma * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape))
    if cfg.interference_db is not None:
        # one interferer with a flat spatial signature and Gaussian symbols on every RE
        gain = 10 ** (cfg.interference_db / 20) / np.sqrt(2)
        signature = gain * (rng.standard_normal(y.shape[0]) + 1j * rng.standard_normal(y.shape[0]))
        symbols = (rng.standard_normal(y.shape[1:])
                   + 1j * rng.standard_normal(y.shape[1:])) / np.sqrt(2)
        y = y + signature[:, None, None] * symbols[None]
    return y * cfg.amplitude, bits, h, phase


def quantize(y):
    """Round to the 16-bit grid with saturation; returns int arrays (i, q)."""
    i = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
    return i, q
