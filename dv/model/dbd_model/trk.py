import math

import numpy as np

KIND_PRE = 0
KIND_HDR = 1
KIND_PAY = 2
KIND_END = 3

ESNO_NONE = -32768
SEG_SYMS = 64
PILOT_SYMS = 4


def _round(x):
    return int(math.floor(x + 0.5))


CORDIC_TABLE = [_round(65536 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(15)]
LG = [_round(4096 * math.log2(1 + f / 128)) for f in range(128)]
EX = [_round(32768 * 2 ** (i / 256)) for i in range(256)]
QS = [_round(16384 * math.sin(2 * math.pi * i / 1024)) for i in range(257)]
WEIGHT = [_round(65536 * (2 * j + 5) / 136) for j in range(SEG_SYMS)]
RECIP = [_round(2 ** 23 / f) for f in range(64, 128)]

# round(2^17 K^2) with K the gain of the 15 micro-rotations
CORDIC_GAIN_SQ = _round(131072 * math.prod(1 + 2.0 ** (-2 * i) for i in range(15)))


def _sat16(x):
    return max(-32768, min(32767, int(x)))


def _signed16(x):
    x &= 0xFFFF
    return x - 0x10000 if x & 0x8000 else x


# BLOCK STATISTICS

def known_point(kind, k, tag, bit):
    if kind == KIND_PRE:
        return 1 - 2 * (tag & 1), 1 - 2 * ((tag >> 1) & 1)
    if kind == KIND_HDR:
        a, b = [(1, 1), (-1, 1), (-1, -1), (1, -1)][k % 4]
        return (-a, -b) if bit else (a, b)
    return 1, 1


class Block:
    def __init__(self):
        self.c_re = 0
        self.c_im = 0
        self.energy = 0
        self.count = 0

    def add(self, r_i, r_q, a, b):
        self.c_re += a * r_i + b * r_q
        self.c_im += a * r_q - b * r_i
        self.energy += (r_i * r_i + r_q * r_q) >> 8
        self.count += 1


def cordic(x, y):
    """(phase in 2^-16 cycles, raw magnitude) of x + j y."""
    x = int(x)
    y = int(y)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 0x8000
    for i in range(15):
        if y < 0:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_TABLE[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_TABLE[i]
    return z % 65536, x


# ESTIMATES

def lg(x):
    x = int(x)
    if x < 1:
        x = 1
    e = x.bit_length() - 1
    f = (x << (7 - e)) - 128 if e < 7 else (x >> (e - 7)) - 128
    return 4096 * e + LG[f]


def block_power(magnitude, count):
    """|C|^2 / n of one block from its raw CORDIC magnitude, with the CORDIC gain squared."""
    count = max(1, int(count))
    if count > 127:
        raise ValueError('block of %d symbols' % count)
    e = count.bit_length() - 1
    f = count << (6 - e)
    return (int(magnitude) ** 2 * RECIP[f - 64]) >> (17 + e)


def estimate(power, energy, count, blocks):
    """(esno in 1/256 dB, LLR scale Q4.12) from the block powers, energies, symbols and blocks of an estimate."""
    energy_term = (energy * CORDIC_GAIN_SQ + 128) >> 8
    signal = count * power - blocks * energy_term
    noise = energy_term - power
    lr = lg(signal) - lg(noise) - lg(count)
    esno = _sat16((lr * 12330 + 32768) >> 16)
    t = lr + 36864
    e = t >> 12
    if t < 0:
        scale = 0
    elif e >= 16:
        scale = 65535
    else:
        scale = (EX[(t >> 4) % 256] << e) >> 15
    return esno, scale


def gain(magnitude, count):
    """(gain mantissa, gain shift) to unit amplitude from the magnitude sum of an estimate."""
    mc = (magnitude * 39797 + 32768) >> 16
    tg = 51200 + lg(count) - lg(mc)
    return EX[(tg >> 4) % 256], min(31, max(1, 15 - (tg >> 12)))


def sincos(phase):
    k = ((int(phase) + 32) >> 6) % 1024
    r = k % 256
    return [(QS[256 - r], QS[r]), (-QS[r], QS[256 - r]), (-QS[256 - r], -QS[r]), (QS[r], -QS[256 - r])][k >> 8]


def correct(r_i, r_q, phase, gain, shift):
    cos, sin = sincos(phase)
    d_i = (r_i * cos + r_q * sin + 8192) >> 14
    d_q = (r_q * cos - r_i * sin + 8192) >> 14
    half = 1 << (shift - 1)
    return _sat16((d_i * gain + half) >> shift), _sat16((d_q * gain + half) >> shift)


# PHASE TRACE

def anchor_phases(header, bits, payload):
    """Header phase and the phase of every complete pilot block of one burst, as the reader measures them.

    header holds the 32 HDR symbols and payload the PAY symbols, as (i, q), and bits is the header result word.
    """
    block = Block()
    for k, (i, q) in enumerate(header):
        block.add(int(i), int(q), *known_point(KIND_HDR, k, 0, (bits >> k) & 1))
    phases = [cordic(block.c_re, block.c_im)[0]]
    period = SEG_SYMS + PILOT_SYMS
    for start in range(0, len(payload) - period + 1, period):
        block = Block()
        for i, q in payload[start + SEG_SYMS:start + period]:
            block.add(int(i), int(q), 1, 1)
        phases.append(cordic(block.c_re, block.c_im)[0])
    return phases


def half_cycle_wraps(phases):
    """Steps between anchors whose short way passes through half a cycle, where the 16-bit phase wraps."""
    count = 0
    for before, after in zip(phases, phases[1:]):
        if not -32768 <= _signed16(before) + _signed16(after - before) <= 32767:
            count += 1
    return count


# STREAM

class _Burst:
    def __init__(self, pre):
        self.pre = pre
        self.header = []
        self.result = None
        self.position = 0
        self.data = []
        self.pilots = Block()
        self.sums = None
        self.anchor = None
        self.gain = None
        self.scale = None
        self.mc = None


class Stream:
    """Per-carrier transaction model: lre_sym and hdr_res in, segments and burst ends out."""

    def __init__(self):
        self.pre_stats = {}
        self.pre_run = {}
        self.bursts = {}
        self.results = {}
        self.segments = []     # (car, first, last, i, q, mc, scale)
        self.ends = []         # (car, code, esno)

    def header_result(self, car, passed, bits, mc):
        self.results.setdefault(car, []).append((passed, bits, mc))

    def symbol(self, car, kind, last, i, q, tag):
        i = int(i)
        q = int(q)
        if kind == KIND_PRE:
            block = self.pre_run.setdefault(car, Block())
            block.add(i, q, *known_point(KIND_PRE, 0, tag, 0))
            if last:
                self.pre_stats[car] = self.pre_run.pop(car)
            return
        burst = self.bursts.get(car)
        if burst is None:
            burst = self.bursts[car] = _Burst(self.pre_stats.get(car))
        if kind == KIND_HDR:
            burst.header.append((i, q))
        elif kind == KIND_PAY:
            self._payload(car, burst, i, q)
        else:
            self._end(car, burst, tag)

    def _start_header(self, car, burst):
        pending = self.results.get(car)
        if not pending:
            raise ValueError('header of carrier %d has no result before its payload' % car)
        burst.result = pending.pop(0)
        _, bits, burst.mc = burst.result
        block = Block()
        for k, (i, q) in enumerate(burst.header):
            block.add(i, q, *known_point(KIND_HDR, k, 0, (bits >> k) & 1))
        phase_h, mag_h = cordic(block.c_re, block.c_im)
        pre = burst.pre
        mag_p = cordic(pre.c_re, pre.c_im)[1]
        burst.sums = [block_power(mag_p, pre.count) + block_power(mag_h, 32), pre.energy + block.energy,
                      pre.count + 32, 2]
        _, burst.scale = estimate(*burst.sums)
        burst.gain = gain(mag_p + mag_h, pre.count + 32)
        burst.anchor = phase_h

    def _payload(self, car, burst, i, q):
        if burst.sums is None:
            self._start_header(car, burst)
        if burst.position < SEG_SYMS:
            burst.data.append((i, q))
        else:
            burst.pilots.add(i, q, 1, 1)
        burst.position += 1
        if burst.position == SEG_SYMS + PILOT_SYMS:
            self._segment(car, burst)

    def _segment(self, car, burst):
        phase_b, magnitude = cordic(burst.pilots.c_re, burst.pilots.c_im)
        delta = _signed16(phase_b - burst.anchor)
        for j, (i, q) in enumerate(burst.data):
            phase = (burst.anchor + ((delta * WEIGHT[j]) >> 16)) % 65536
            out_i, out_q = correct(i, q, phase, *burst.gain)
            self.segments.append((car, int(j == 0), int(j == SEG_SYMS - 1), out_i, out_q, burst.mc, burst.scale))
        burst.sums[0] += block_power(magnitude, PILOT_SYMS)
        burst.sums[1] += burst.pilots.energy
        burst.sums[2] += PILOT_SYMS
        burst.sums[3] += 1
        burst.anchor = phase_b
        burst.data = []
        burst.pilots = Block()
        burst.position = 0

    def _end(self, car, burst, code):
        if len(burst.header) == 32 and burst.sums is None:
            self._start_header(car, burst)
        esno = estimate(*burst.sums)[0] if burst.sums is not None else ESNO_NONE
        self.ends.append((car, int(code), esno))
        del self.bursts[car]
