import math
from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

from . import fx

NCAR = 8
HDR_SYMS = 32
SEG_SYMS = 64
QUEUE_DEPTH = 4
PRE_CREDITS = 2
TRK_CREDITS = 136

KIND_PRE, KIND_HDR, KIND_PAY, KIND_END = 0, 1, 2, 3
END_DONE, END_ABORT, END_REJECT, END_DENY = 0, 1, 2, 3

EVT_WINDOW = 0
EVT_DETECT = 1
EVT_NO_DETECT = 2
EVT_PLAN_CONFLICT = 3
EVT_CAR_DISABLED = 4
EVT_OVERRUN = 5

MC_MOD_LSB = 0
MC_LONG_BIT = 14

PHASE_INDEX = (0, 1, 3, 2)       # QPSK index q to quadrant


# UW AND DIFFERENTIAL METRIC

def differential_uw(uw, l0):
    """m(k) for k = 1 .. L0 - 1, u(k) = j^m(k); entry 0 unused."""
    p = np.array([PHASE_INDEX[int(q)] for q in uw[:l0]], dtype=np.int64)
    m = np.zeros(l0, dtype=np.int64)
    m[1:] = (p[1:] - p[:-1]) % 4
    return m


def differential(ri, rq, n):
    """d(n) = r(n) r*(n - 2) for an array of positions n, each part rounded half up to 18 bits."""
    ai, aq = ri[n], rq[n]
    bi, bq = ri[n - 2], rq[n - 2]
    re = ai * bi + aq * bq
    im = aq * bi - ai * bq
    re = np.clip(fx.sat(fx.shr_round(re, 14), 18), -131071, 131071)
    im = np.clip(fx.sat(fx.shr_round(im, 14), 18), -131071, 131071)
    return re, im


def rotate_back(x, y, m):
    """(x + j y) times j^-m."""
    out_x = np.select([m == 0, m == 1, m == 2], [x, y, -x], -y)
    out_y = np.select([m == 0, m == 1, m == 2], [y, -x, -y], x)
    return out_x, out_y


def magnitude(x, y):
    ax, ay = np.abs(x), np.abs(y)
    return np.maximum(ax, ay) + (np.minimum(ax, ay) >> 1)


def metric(ri, rq, n0, m, eta):
    """G and T of one hypothesis at preamble start n0."""
    l0 = len(m)
    k = np.arange(1, l0)
    x, y = differential(ri, rq, n0 + 2 * k)
    cx, cy = rotate_back(x, y, m[1:])
    c_re, c_im = int(cx.sum()), int(cy.sum())
    power = int(magnitude(x, y).sum())

    # full-width squares, Python integers because eta P^2 needs 66 bits
    g = c_re * c_re + c_im * c_im
    t = (eta * power * power) >> 16
    return g, t


# PEAK FRACTION

FRACTION_ROLLOFF = 0.25


def _raised_cosine(t):
    if t == 0.0:
        return 1.0
    beta = FRACTION_ROLLOFF
    return math.sin(math.pi * t) / (math.pi * t) * math.cos(math.pi * beta * t) / (1.0 - (2.0 * beta * t) ** 2)


def parabola_fraction(offset):
    """Parabola fraction of G(tau) = p((tau - offset) / 2)^4 at tau = -1, 0, 1, p the raised cosine."""
    a, b, c = (_raised_cosine((tau - offset) / 2.0) ** 4 for tau in (-1, 0, 1))
    return (c - a) / (2.0 * (2.0 * b - a - c))


def fraction_table():
    """F[q], the offset in 1/256 sample whose parabola fraction is (q + 1/2) / 256, F[0] = 0."""
    table = [0]
    for q in range(1, 128):
        target = (q + 0.5) / 256.0
        low, high = 0.0, 0.5
        for _ in range(60):
            middle = (low + high) / 2.0
            if parabola_fraction(middle) < target:
                low = middle
            else:
                high = middle
        table.append(int(math.floor(256.0 * (low + high) / 2.0 + 0.5)))
    return table


F = fraction_table()


def fraction(a, b, c):
    num = c - a
    den = 2 * (2 * b - a - c)
    sign = (num > 0) - (num < 0)
    if den <= 0 or 2 * abs(num) >= den:
        return sign * 128
    return sign * F[(256 * abs(num)) // den]


@dataclass
class Acquisition:
    detect: bool
    tau: int = 0
    delta: int = 0
    n_det: int = 0
    timing: int = 0
    pos0: int = 0
    g: list = field(default_factory=list)
    t: list = field(default_factory=list)


def nominal_position(marker, start, fdelay):
    """p0 of a window: its marker count, two samples per symbol of start, and the carrier's filter delay."""
    return marker + 2 * start + fdelay


def span(p0, l0, win):
    """First and last sample the engine reads for a window at p0."""
    return p0 - 2 * win - 1, p0 + 2 * win + 2 * l0 - 1


def acquire(ri, rq, p0, l0, win, uw, eta):
    """Search one window. ri, rq are indexed by sample count n."""
    first, _ = span(p0, l0, win)
    if first < 0:
        raise ValueError('span starts at sample %d, before the first sample, so the window is an overrun' % first)
    m = differential_uw(uw, l0)
    taus = list(range(-2 * win - 1, 2 * win + 2))
    g_all, t_all = [], []
    for tau in taus:
        g, t = metric(ri, rq, p0 + tau, m, eta)
        g_all.append(g)
        t_all.append(t)
    best = None
    for index, tau in enumerate(taus):
        if abs(tau) > 2 * win or g_all[index] < t_all[index]:
            continue
        if best is None or g_all[index] > g_all[best]:
            best = index
    if best is None:
        return Acquisition(False, g=g_all, t=t_all)
    tau = taus[best]
    delta = fraction(g_all[best - 1], g_all[best], g_all[best + 1])
    n_det = p0 + tau
    return Acquisition(True, tau, delta, n_det, 256 * tau + delta, (n_det << 16) + 256 * delta, g_all, t_all)


# SYMBOL INTERPOLATOR AND GARDNER LOOP

def _lagrange(j, x):
    if j == -1:
        return -x * (x - 1) * (x - 2) / 6
    if j == 0:
        return (x + 1) * (x - 1) * (x - 2) / 2
    if j == 1:
        return -(x + 1) * x * (x - 2) / 2
    return (x + 1) * x * (x - 1) / 6


def interp_table():
    """H_j(m) for m = 0 .. 63 (rows) and j = -1 .. 2 (columns)."""
    table = np.zeros((64, 4), dtype=np.int64)
    for m in range(64):
        x = Fraction(m, 64)
        for column, j in enumerate((-1, 0, 1, 2)):
            value = (1 << 14) * _lagrange(j, x) + Fraction(1, 2)
            table[m, column] = value.numerator // value.denominator
    return table


H = interp_table()
POS_W = 48


def interpolate(ri, rq, n, m):
    taps = H[m]
    acc_i = int(taps @ ri[n - 1:n + 3])
    acc_q = int(taps @ rq[n - 1:n + 3])
    return int(fx.sat(fx.shr_round(acc_i, 14), 16)), int(fx.sat(fx.shr_round(acc_q, 14), 16))


def clamp(x, lo, hi):
    return lo if x < lo else hi if x > hi else x


def loop_round(x, k):
    """Half up, (x + floor(2^k / 2)) >> k, so x itself for k = 0."""
    return (x + ((1 << k) >> 1)) >> k


class Track:
    """Symbols of one burst at its timing, the Gardner loop acting from symbol L0 on."""

    def __init__(self, ri, rq, pos0, l0, loop):
        self.ri = ri
        self.rq = rq
        self.l0 = l0
        self.kp = loop & 0xF
        self.ki = (loop >> 4) & 0xF
        self.pos = pos0 & ((1 << POS_W) - 1)
        self.index = 0
        self.integ = 0
        self.v = []
        self.last = None
        self.positions = []

    def sample_span(self):
        """Oldest and newest sample the next symbol reads."""
        n = self.pos >> 16
        return n - 2, n + 2

    def next(self):
        n = self.pos >> 16
        if n - 2 < 0:
            raise ValueError('symbol %d reads sample %d, before the first sample, so the burst is an overrun'
                             % (self.index, n - 2))
        m = (self.pos >> 10) & 0x3F
        y = interpolate(self.ri, self.rq, n, m)
        h = interpolate(self.ri, self.rq, n - 1, m)
        i = self.index
        self.positions.append(self.pos)
        if i >= self.l0:
            e = (h[0] * (self.last[0] - y[0]) + h[1] * (self.last[1] - y[1])) >> 8
            self.integ = clamp(self.integ + loop_round(e, self.ki), -(1 << 15), 1 << 15)
            v = clamp(loop_round(e, self.kp) + self.integ, -(1 << 15), 1 << 15)
        else:
            v = 0
        self.v.append(v)
        lagged = self.v[i - 7] if i - 7 >= 0 else 0
        self.pos = (self.pos + (1 << 17) + lagged) & ((1 << POS_W) - 1)
        self.last = y
        self.index += 1
        return y


def payload_symbols(mc):
    mod = (mc >> MC_MOD_LSB) & 3
    bits = {0: 2, 1: 3, 2: 4, 3: 4}[mod]
    n = 6144 if (mc >> MC_LONG_BIT) & 1 else 1536
    s = n // bits
    return s + s // 16


# BURST RECORDS

@dataclass
class Window:
    car: int
    vno: int
    slot: int
    start: int
    len: int
    mcmask: int
    sfn: int
    clock: int = 0


@dataclass
class Burst:
    window: Window
    acq: Acquisition
    l0: int
    uw: np.ndarray
    sftime: int
    track: Track
    pre: list = field(default_factory=list)      # (i, q, tag)
    hdr: list = field(default_factory=list)
    pay: list = field(default_factory=list)

    def context(self):
        w = self.window
        return (w.car, w.vno, w.slot, w.len, w.mcmask, self.l0, self.acq.timing, w.sfn, self.sftime)


def collect(burst):
    """Preamble and header symbols, computed before anything is sent."""
    for k in range(burst.l0):
        y = burst.track.next()
        burst.pre.append((y[0], y[1], int(burst.uw[k])))
    for _ in range(HDR_SYMS):
        y = burst.track.next()
        burst.hdr.append((y[0], y[1], 0))
    return burst


def payload(burst, mc):
    for _ in range(payload_symbols(mc)):
        y = burst.track.next()
        burst.pay.append((y[0], y[1], 0))
    return burst


def stream(burst, end_code):
    """The symbol lines of one burst: (kind, last, i, q, tag)."""
    out = []
    for index, (i, q, tag) in enumerate(burst.pre):
        out.append((KIND_PRE, int(index == len(burst.pre) - 1), i, q, tag))
    if end_code in (END_DONE, END_ABORT, END_REJECT, END_DENY):
        for index, (i, q, tag) in enumerate(burst.hdr):
            out.append((KIND_HDR, int(index == len(burst.hdr) - 1), i, q, 0))
    for index, (i, q, tag) in enumerate(burst.pay):
        out.append((KIND_PAY, int(index == len(burst.pay) - 1 and end_code == END_DONE), i, q, 0))
    out.append((KIND_END, 1, 0, 0, end_code))
    return out


# CARRIER SAMPLE STORE

# A negative word (n < 0) lies before the carrier's first sample of its epoch. It counts as overwritten at clock -1,
# ahead of every stimulus clock, so its reader is always an overrun.
BEFORE_FIRST = -1
COUNT_MASK = (1 << 32) - 1


def before(a, b):
    """Position a lies before b, by the sign of their 32-bit difference."""
    return bool(((a - b) & COUNT_MASK) >> 31)


def marker_missed(strobe_clocks, enabled_at, clock):
    """No strobe of the window's number came after the clock of the carrier's enable and up to clock, so no marker
    can be latched. A strobe in the clock of the enable itself leaves the entry missed too."""
    return not any(enabled_at < at <= clock for at in strobe_clocks)


class Samples:
    """One carrier's matched-filter samples of one epoch by count n, with the clock each was written.

    The count restarts at 1 at every enable, so each epoch has its own store. A jump of the count (jump_at and jump,
    both multiples of 4) stands for a long stretch of samples that nothing reads: sample n >= jump_at carries the
    count n + jump.
    """

    def __init__(self, capacity, jump_at=0, jump=0):
        self.ri = np.zeros(capacity + 8, dtype=np.int64)
        self.rq = np.zeros(capacity + 8, dtype=np.int64)
        self.clock = np.full(capacity + 8, -1, dtype=np.int64)
        self.count = 0
        self.jump_at = jump_at
        self.jump = jump

    def real(self, n):
        """The count det sees for sample n, before the 32-bit wrap."""
        return n + self.jump if self.jump and n >= self.jump_at else n

    def put(self, n, i, q, clock):
        self.ri[n] = i
        self.rq[n] = q
        self.clock[n] = clock
        self.count = max(self.count, n)

    def word_written(self, n):
        """Clock at which the word holding sample n is written, None if never."""
        if n < 0:
            return None
        last = (n // 4) * 4 + 3
        if last >= len(self.clock) or self.clock[last] < 0:
            return None
        return int(self.clock[last]) + 1

    def overwritten_at(self, n, rsize):
        """Clock at which the word holding sample n is overwritten, None if never."""
        if n < 0:
            return BEFORE_FIRST
        return self.word_written(n + 4 * rsize)

    def end_aged_at(self, n, rsize):
        """Clock at which E(c) = n is unset: the first word rsize words or more past it is written, None if never."""
        word = n // 4 + rsize
        if self.jump and n < self.jump_at <= 4 * word:
            word = max(self.jump_at // 4, word - self.jump // 4)
        return self.word_written(4 * word)
