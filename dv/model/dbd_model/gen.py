import hashlib
from dataclasses import dataclass, field

import numpy as np

from . import constellation

FS = 80e6
HDR_SYMS = 32
SEG_SYMS = 64
PILOT_SYMS = 4
UW_MAX = 96
NUW = 4

KIND_PRE = 0
KIND_HDR = 1
KIND_PAY = 2
KIND_PILOT = 3


# SEEDS

def seed_of(name):
    """Deterministic 64-bit seed from a readable name."""
    digest = hashlib.sha256(str(name).encode()).digest()
    return int.from_bytes(digest[:8], 'little')


def rng_for(name):
    return np.random.default_rng(seed_of(name))


# UW TABLE

def differential_sidelobe(indices):
    c = constellation.qpsk_point(indices)
    u = c[1:] * np.conj(c[:-1])
    full = np.abs(np.correlate(u, u, mode='full'))
    centre = len(u) - 1
    full[centre] = 0.0
    return full.max() / len(u)


def uw_table(name='uw_table', candidates=64):
    """Four 96-symbol QPSK index sequences with low differential sidelobes at L0 = 32, 64 and 96."""
    rng = rng_for(name)
    table = np.zeros((NUW, UW_MAX), dtype=np.int64)
    for entry in range(NUW):
        best = None
        best_score = None
        for _ in range(candidates):
            seq = rng.integers(0, 4, UW_MAX)
            score = max(differential_sidelobe(seq[:length]) for length in (32, 64, 96))
            if best_score is None or score < best_score:
                best, best_score = seq, score
        table[entry] = best
    return table


# BURST CONTENT

@dataclass
class ModCod:
    mod: int                 # constellation.QPSK, PSK8 or APSK16
    code: int                # code directory index
    gamma: int = 0           # ring ratio, Q3.5 code
    long: bool = False
    valid: bool = True

    @property
    def m(self):
        return constellation.BITS_PER_SYMBOL[self.mod]


@dataclass
class Burst:
    carrier: int
    vno_tag: int
    modcod_index: int
    modcod: ModCod
    l0: int
    uw: np.ndarray
    header: int = 0
    header_bits: np.ndarray = None
    info_bits: np.ndarray = None
    codeword: np.ndarray = None
    symbols: np.ndarray = None
    kinds: np.ndarray = None
    data_bits: np.ndarray = None     # (S, m), as mapped

    @property
    def n_symbols(self):
        return len(self.symbols)


def burst_symbols(l0, n, m):
    s = n // m
    return l0 + HDR_SYMS + s + (s // SEG_SYMS) * PILOT_SYMS


def payload_bits(rng, k):
    from . import crc
    info = np.zeros(k, dtype=np.uint8)
    info[:k - 16] = rng.integers(0, 2, k - 16)
    value = crc.crc16(info[:k - 16])
    for bit in range(16):
        info[k - 16 + bit] = (value >> (15 - bit)) & 1
    return info


def interleave(codeword, m):
    """Data symbol j carries codeword bits b (N/m) + j, b = 0 first."""
    cw = np.asarray(codeword, dtype=np.uint8)
    return cw.reshape(m, -1).T.copy()


def deinterleave(data_bits):
    return np.asarray(data_bits).T.reshape(-1)


def insert_pilots(data):
    pilot = constellation.qpsk_point(0)
    out = []
    kinds = []
    for start in range(0, len(data), SEG_SYMS):
        segment = data[start:start + SEG_SYMS]
        out.append(segment)
        kinds.append(np.full(len(segment), KIND_PAY))
        out.append(np.full(PILOT_SYMS, pilot))
        kinds.append(np.full(PILOT_SYMS, KIND_PILOT))
    return np.concatenate(out), np.concatenate(kinds)


def header_word(vno_tag, modcod_index):
    return ((vno_tag & 7) << 3) | (modcod_index & 7)


def build_burst(rng, code, modcod, modcod_index, vno_tag, carrier, l0, uw_indices,
                header=None, info_bits=None):
    """One burst at symbol rate. header overrides the 6 header bits (for error cases)."""
    from . import encoder, rm
    burst = Burst(carrier=carrier, vno_tag=vno_tag, modcod_index=modcod_index,
                  modcod=modcod, l0=l0, uw=np.asarray(uw_indices[:l0], dtype=np.int64))
    burst.header = header_word(vno_tag, modcod_index) if header is None else header
    burst.header_bits = np.asarray(rm.encode(burst.header), dtype=np.uint8)
    if info_bits is None:
        info_bits = payload_bits(rng, code.K)
    burst.info_bits = np.asarray(info_bits, dtype=np.uint8)
    burst.codeword = np.asarray(encoder.encode(code, burst.info_bits), dtype=np.uint8)
    if len(burst.codeword) != code.N:
        raise ValueError('encoder returned %d bits for N = %d' % (len(burst.codeword), code.N))

    burst.data_bits = interleave(burst.codeword, modcod.m)
    data = constellation.map_bits(modcod.mod, burst.data_bits, modcod.gamma)
    payload, pay_kinds = insert_pilots(data)
    preamble = constellation.qpsk_point(burst.uw)
    head = constellation.pi2_bpsk(burst.header_bits)
    burst.symbols = np.concatenate([preamble, head, payload])
    burst.kinds = np.concatenate([np.full(l0, KIND_PRE), np.full(HDR_SYMS, KIND_HDR), pay_kinds])
    return burst


def strip_pilots(payload):
    payload = np.asarray(payload)
    period = SEG_SYMS + PILOT_SYMS
    keep = (np.arange(len(payload)) % period) < SEG_SYMS
    return payload[keep]


# PULSE SHAPING

def rrc(tau, beta):
    """Root-raised-cosine pulse of unit energy, time in symbols."""
    tau = np.asarray(tau, dtype=np.float64)
    out = np.empty_like(tau)
    at_zero = np.abs(tau) < 1e-9
    at_edge = np.abs(np.abs(tau) - 1.0 / (4.0 * beta)) < 1e-9
    rest = ~(at_zero | at_edge)
    t = tau[rest]
    out[rest] = (np.sin(np.pi * t * (1 - beta)) + 4 * beta * t * np.cos(np.pi * t * (1 + beta))) / \
                (np.pi * t * (1 - (4 * beta * t) ** 2))
    out[at_zero] = 1 - beta + 4 * beta / np.pi
    edge = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta)) +
                                (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    out[at_edge] = edge
    return out


ROLLOFF = {0: 0.20, 1: 0.25, 2: 0.35}


def shape(symbols, symbol_times, rate, beta, first_clock, n_clocks, span=10):
    """Baseband samples at FS for clocks first_clock .. first_clock + n_clocks - 1.

    symbol_times are the pulse centres in clocks (float), unit-power output.
    """
    out = np.zeros(n_clocks, dtype=np.complex128)
    per_symbol = FS / rate
    reach = span * per_symbol
    for value, centre in zip(symbols, symbol_times):
        lo = max(int(np.ceil(centre - reach)), first_clock)
        hi = min(int(np.floor(centre + reach)), first_clock + n_clocks - 1)
        if hi < lo:
            continue
        clocks = np.arange(lo, hi + 1)
        out[lo - first_clock:hi - first_clock + 1] += value * rrc((clocks - centre) / per_symbol, beta)
    return out


# TIME PLAN

@dataclass
class Slot:
    carrier: int
    vno: int
    start: int               # carrier symbols from the superframe boundary
    length: int              # symbols
    mcmask: int = 0xFF
    superframe: int = 1      # strobe number the start is measured from


@dataclass
class Carrier:
    index: int
    rate: float              # symbols per second
    centre: float            # Hz inside the slice, -32 MHz to 32 MHz
    rolloff: int = 1         # 0 = 0.20, 1 = 0.25, 2 = 0.35
    uwsel: int = 0
    l0: int = 64
    win: int = 8
    loop: int = 0x64
    amplitude: float = 1500.0
    halfwidth: int = None    # search half-width W programmed instead of the smallest legal one

    @property
    def beta(self):
        return ROLLOFF[self.rolloff]

    @property
    def clocks_per_symbol(self):
        return FS / self.rate

    def decim(self):
        """Halfband stages D that put 80/2^D MS/s at 2 to 4 samples per symbol."""
        for d in range(1, 8):
            sps = FS / (1 << d) / self.rate
            if 2.0 <= sps <= 4.0:
                return d
        raise ValueError('no decimation for %g sym/s' % self.rate)

    def mfstep(self):
        """Farrow input samples per output sample, Q2.30."""
        sps = FS / (1 << self.decim()) / self.rate
        return int(round(sps / 2.0 * (1 << 30)))

    def cps(self):
        return int(round(self.clocks_per_symbol * (1 << 14)))

    def nco(self):
        """Phase step that brings the carrier centre to zero, 2^-32 cycles per clock."""
        return int(round(self.centre / FS * (1 << 32))) & 0xFFFFFFFF


@dataclass
class Placed:
    burst: Burst
    slot: Slot
    slot_index: int
    strobe_clock: int
    first_clock: float       # centre of the first preamble symbol, in clocks
    impairment: object = None
    expect: str = 'record'
    tags: dict = field(default_factory=dict)


def place_time(strobe_clock, slot, carrier):
    return strobe_clock + slot.start * carrier.clocks_per_symbol
