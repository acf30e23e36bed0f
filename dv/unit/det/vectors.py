import argparse
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from dbd_model import constellation, det, fx, gen  # noqa: E402

MARGIN = 2000
LRE_EST_DELAY = 100
TRK_DELAY = 20
HDR_SYMBOLS = 32
CLOCK_HZ = 80e6
MC_QPSK = (1 << 16) | (3 << 2)                  # QPSK, code 3, short
MC_APSK = (1 << 16) | (90 << 6) | (6 << 2) | 2    # 16APSK, code 6, short
EMPTY_WINDOWS = 48
READ_EDGES = ('read_overwritten', 'read_one_short')
LATER_EDGES = ('later_read_overwritten', 'later_read_one_short')
SHORT_DISABLES = ('short_disable_slot', 'short_disable_header')
HOLD_CLOCKS = 7000
RESUME_CLOCKS = 16   # clocks a resumed payload symbol may take, a bound the specification does not give
ENGINE_SLACK = 16    # clocks the engine's result may come before its estimate, a bound the specification does not give
PRE_SLACK = 20       # clocks from the end of Collect to the end of the PRE run, beyond its L0 symbols, a bound the
                     # specification does not give
HEAD_SLACK = 16      # clocks from a window's arrival to the head of an empty queue, a bound the specification does not
                     # give
COLLECT_CLOCKS = 6   # clocks per symbol of a Collect behind its samples, a bound the specification does not give
FIELDS = 2           # a switch that writes the next epoch's fields while the carrier is disabled


@dataclass
class Lane:
    car: int
    period: float        # clocks between samples
    l0: int
    win: int
    uwsel: int
    rbase: int
    rsize: int
    loop: int
    amplitude: float
    esno: float = 25.0
    bursts: list = field(default_factory=list)
    markers: dict = field(default_factory=lambda: {1: 60})   # superframe number to marker count
    count: int = 0       # samples sent, 0 for the case length
    enable_at: int = 0   # clock the carrier is enabled for this epoch, 0 when enabled with the configuration
    disable_at: int = 0  # clock the carrier is disabled after this epoch, 0 for never
    jump_at: int = 0     # first sample whose count jumps by jump, see det.Samples
    jump: int = 0
    fdelay: int = 0      # CAR_FDELAY, filter delay in samples
    cut: tuple = None    # (n, g[, low]): disabled g clocks after the write of sample n, the next lane enabled low
                         # clocks later (300 when not given)
    phase: tuple = None  # (residue, modulus) of every sample's clock, None for a random offset
    hold: tuple = None   # (burst, phase, words, clocks): the stream stops for clocks once its word count is words
                         # past the oldest word that the first read of the burst in phase needs
    credits: tuple = None  # (sent, delay): trk keeps its credits back once the first burst has sent sent PAY
                           # symbols, and returns them delay clocks after the hold of the stream starts
    aim: tuple = None    # (sfn, j): enabled j clocks from the strobe of sfn, which is placed with the enable
    rewrite: bool = False  # the cut is made with C lines, and the next lane's fields are written halfway through it


@dataclass
class Plan:
    """One burst or window of a case."""
    car: int
    vno: int
    slot: int
    at: float            # true preamble start, 2-sps samples from count 1
    start_error: int     # symbols added to the nominal start
    mc: int
    passes: bool = True
    grant: bool = True
    hdelay: int = 30
    adelay: int = 12
    freq: float = 0.0    # cycles per symbol
    present: bool = True
    late: int = 0        # clocks the window is held back
    duplicate: bool = False
    sfn: int = 1
    issue: int = 0       # sample count the window is issued at, 0 for the usual lead
    start: int = None    # window start in symbols, None to derive it from the preamble position


# SIGNAL

def raised_cosine(t, beta):
    t = np.asarray(t, dtype=np.float64)
    out = np.sinc(t) * np.cos(np.pi * beta * t)
    den = 1 - (2 * beta * t) ** 2
    edge = np.abs(den) < 1e-9
    out[~edge] /= den[~edge]
    out[edge] = np.pi / 4 * np.sinc(1 / (2 * beta))
    return out


def lane_signal(rng, lane, count, uw_table):
    """2-sps matched filter output of one carrier over samples 1 .. count."""
    x = np.zeros(count + 1, dtype=np.complex128)
    n = np.arange(count + 1, dtype=np.float64)
    for burst in lane.bursts:
        if not burst.present or burst.duplicate:
            continue
        pay = det.payload_symbols(burst.mc)
        mod = burst.mc & 3
        data = constellation.map_bits(mod, rng.integers(0, 2, (pay, constellation.BITS_PER_SYMBOL[mod])),
                                      (burst.mc >> 6) & 0xFF)
        head = constellation.pi2_bpsk(rng.integers(0, 2, 32))
        pre = constellation.qpsk_point(uw_table[lane.uwsel][:lane.l0])
        symbols = np.concatenate([pre, head, data])
        phase = 2 * np.pi * (burst.freq * np.arange(len(symbols)) + rng.random())
        symbols = symbols * np.exp(1j * phase)
        lo = int(burst.at) - 40
        hi = min(int(burst.at + 2 * len(symbols)) + 40, count)
        for k, value in enumerate(symbols):
            centre = burst.at + 2 * k
            a, b = max(int(centre) - 24, lo, 0), min(int(centre) + 25, hi)
            x[a:b] += value * raised_cosine((n[a:b] - centre) / 2.0, 0.25)
    sigma = lane.amplitude / np.sqrt(10 ** (lane.esno / 10.0))
    noise = rng.normal(0, sigma / np.sqrt(2), (2, count + 1))
    x = lane.amplitude * x + noise[0] + 1j * noise[1]
    return fx.sat(np.floor(x.real + 0.5), 16), fx.sat(np.floor(x.imag + 0.5), 16)


# CASES

def engine_clocks(lane):
    """Clocks from the write of a window's last span word to its result, as estimated by the acquisition engine note."""
    return 2 * lane.l0 + 4 * lane.win + 53


def narrow_spread(rate):
    """Largest distance in samples of a preamble from p0 when the burst itself is on time."""
    decim = gen.Carrier(0, rate, 0.0).decim()
    return 0.5 + 3 * (1 << decim) * rate / CLOCK_HZ


def directed(seed_name, rng):
    """Lanes and sample count of the directed cases, None for the others."""
    if seed_name == 'full_queue':
        lane = Lane(2, 3, 64, 5, 1, 0, 700, 0xA8, 6000)
        at = 1300.4
        for slot in range(5):
            mc = MC_QPSK if slot % 2 else MC_APSK
            lane.bursts.append(Plan(2, 1 + slot if slot < 4 else 6, slot, at, slot % 3 - 1, mc, issue=100))
            at += 2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(mc)) + 150.3
        return [lane], int(at) + 2000
    if seed_name == 'straddle':
        lane = Lane(5, 3, 64, 4, 3, 200, 800, 0xB9, 6500, markers={1: 60, 2: 3000})
        lane.bursts = [Plan(5, 2, 0, 500.3, 1, MC_APSK),
                       Plan(5, 2, 1, 2950.7, -1, MC_QPSK, issue=3250),
                       Plan(5, 3, 0, 5000.2, 0, MC_APSK, sfn=2)]
        return [lane], 8100
    if seed_name == 'slow_and_fast':
        slow = Lane(1, 160, 32, 2, 0, 0, 64, 0x98, 5000, markers={1: 4}, count=220)
        slow.bursts = [Plan(1, 0, 0, 30.5, 0, MC_QPSK, grant=False)]
        fast = Lane(4, 2.5, 64, 4, 2, 100, 400, 0xB8, 6000)
        at = 300.2
        for slot in range(7):
            fast.bursts.append(Plan(4, 5, slot, at, int(rng.integers(-2, 3)), MC_APSK,
                                    hdelay=int(rng.integers(10, 120)), adelay=int(rng.integers(2, 40)),
                                    freq=float(rng.uniform(-0.003, 0.003))))
            at += 1100 + rng.uniform(0, 1)
        return [slow, fast], int(at) + 2000
    if seed_name == 'fast_carrier':
        lane = Lane(3, 2.5, 96, 8, 1, 0, 1024, 0xC8, 7000, esno=20.0)
        at = 250.0 + rng.uniform(0, 1)
        for slot in range(8):
            mc = MC_QPSK if slot % 3 == 1 else MC_APSK
            lane.bursts.append(Plan(3, int(rng.integers(0, 8)), slot, at, int(rng.integers(-4, 5)), mc,
                                    hdelay=int(rng.integers(10, 120)), adelay=int(rng.integers(2, 40)),
                                    freq=float(rng.uniform(-0.004, 0.004))))
            at += 2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(mc)) + 16 + rng.uniform(0, 4)
        return [lane], int(at) + 2000
    if seed_name == 'catch_up':
        # Symbol instants on the sample grid, so the jitter of the locked loop now and then puts
        # three symbols into one window word, and a long admission wait, so every payload starts
        # far behind its samples and is served every second clock.
        lane = Lane(3, 2.5, 64, 4, 1, 0, 1024, 0xB9, 7000, esno=25.0)
        at = 250.0
        for slot in range(3):
            lane.bursts.append(Plan(3, 2 + slot, slot, at, 0, MC_QPSK, adelay=1500))
            at += 2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 2500
        return [lane], int(at) + 2000
    if seed_name == 'low_level':
        weak = Lane(0, 4, 64, 4, 0, 0, 500, 0xA8, 640.0, esno=10.0)
        faint = Lane(6, 3, 96, 6, 2, 520, 500, 0xB9, 900.0, esno=13.0)
        for lane in (weak, faint):
            at = 300.0 + rng.uniform(0, 40)
            for slot in range(4):
                lane.bursts.append(Plan(lane.car, 2 + slot, slot, at, int(rng.integers(-2, 3)), MC_QPSK,
                                        present=slot != 2, freq=float(rng.uniform(-0.003, 0.003))))
                at += 2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + rng.uniform(20, 200)
        return [weak, faint], int(at) + 2000
    if seed_name == 'reenable':
        first = Lane(2, 3, 64, 5, 1, 0, 700, 0xA8, 6000, count=4800)
        first.bursts = [Plan(2, 1, 0, 400.3, 1, MC_QPSK), Plan(2, 1, 1, 2600.6, -1, MC_QPSK)]
        first.disable_at = int(first.count * first.period) + 600
        second = Lane(2, 3, 64, 5, 1, 0, 700, 0xA8, 6000, markers={2: 4}, count=4800)
        second.enable_at = first.disable_at + 300
        second.bursts = [Plan(2, 3, 2, 10.3, 0, MC_QPSK, present=False, sfn=2),
                         Plan(2, 3, 3, 300.3, 0, MC_QPSK, sfn=2), Plan(2, 3, 4, 2200.7, 1, MC_QPSK, sfn=2)]
        return [first, second], 0
    if seed_name == 'enable_at_strobe':
        # Carriers 2, 4 and 6 are enabled in the clocks P - 1, P and P + 1 of strobe 2. Only carrier 2 finds the
        # carrier enabled in the clock before the pulse, so only its stream carries a marker for superframe 2.
        lanes = []
        for j, car, period, rbase, vnos in ((-1, 2, 3, 0, (1, 2)), (0, 4, 4, 570, (3, 4)), (1, 6, 6, 1140, (6, 7))):
            lane = Lane(car, period, 64, 5, 2 + j, rbase, 560, 0xA8, 6000, markers={3: 2300}, enable_at=1000 + j,
                        aim=(2, j))
            if j < 0:
                lane.markers[2] = 40
                lane.bursts = [Plan(car, vnos[0], 0, 400.3, 0, MC_QPSK, sfn=2)]
            else:
                lane.bursts = [Plan(car, vnos[0], 0, 400.3, 0, MC_QPSK, sfn=2, issue=200),
                               Plan(car, vnos[0], 1, 1200.6, 0, MC_QPSK, present=False, sfn=2, issue=210)]
            lane.bursts.append(Plan(car, vnos[1], 2, 2600.6, 1, MC_QPSK, sfn=3))
            lanes.append(lane)
        return lanes, 2600 + 2 * (64 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 200
    if seed_name == 'disable_in_collect':
        # Each epoch but the last is disabled in the middle of its burst's header, 0 to 2 clocks after a
        # header word is written, so the disable meets the window's refill of that word. The last
        # epoch's burst must then run to END DONE on the same carrier.
        epochs = []
        for sfn, wait in ((1, 0), (2, 1), (3, 2)):
            lane = Lane(4, 160, 32, 2, 2, 300, 256, 0x98, 6000, markers={sfn: 40}, count=175, cut=(175, wait))
            lane.bursts = [Plan(4, 1 + sfn, sfn, 80.3, 0, MC_QPSK, sfn=sfn)]
            epochs.append(lane)
        last = Lane(4, 160, 32, 2, 2, 300, 256, 0x98, 6000, markers={0: 40})
        last.bursts = [Plan(4, 6, 4, 80.6, 1, MC_QPSK, sfn=0)]
        last.count = int(last.bursts[0].at) + 2 * (last.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 100
        return epochs + [last], 0
    if seed_name == 'quiet_carrier':
        lane = Lane(4, 3, 64, 5, 2, 100, 400, 0xB9, 6000, markers={1: 60, 2: 3400}, jump_at=3000)
        lane.bursts = [Plan(4, 2, 0, 400.3, 0, MC_QPSK), Plan(4, 2, 1, 3700.6, 1, MC_QPSK, sfn=2)]
        # a jump of 2^31 stands for a quiet stretch long enough to put the new span's s0 - E(c) past the sign bit
        lane.jump = 1 << 31
        return [lane], int(lane.bursts[-1].at) + 2000
    if seed_name == 'missed_marker':
        lane = Lane(5, 3, 64, 4, 3, 200, 800, 0xB9, 6500, markers={2: 1300}, enable_at=600)
        lane.bursts = [Plan(5, 4, 0, 300.5, 0, MC_QPSK, present=False, issue=200),
                       Plan(5, 6, 1, 1700.3, 1, MC_QPSK, sfn=2)]
        return [lane], int(lane.bursts[-1].at) + 2000
    if seed_name in ('narrow_window_slow', 'narrow_window_fast'):
        # W = 1, the smallest legal, with each preamble placed off p0 by up to the spread of the filter delay
        slow = seed_name == 'narrow_window_slow'
        rate = 0.25e6 if slow else 16e6
        lane = Lane(6 if slow else 3, CLOCK_HZ / (2 * rate), 32 if slow else 64, 1, 2 if slow else 1, 0,
                    128 if slow else 1024, 0x98 if slow else 0xB8, 6000, fdelay=24 if slow else 20, markers={1: 13})
        reach = narrow_spread(rate)
        offsets = [-reach, reach] + [float(rng.uniform(-reach, reach)) for _ in range(1 if slow else 4)]
        start = 12
        for slot, offset in enumerate(offsets):
            at = det.nominal_position(lane.markers[1], start, lane.fdelay) + offset
            lane.bursts.append(Plan(lane.car, 2, slot, at, 0, MC_QPSK, start=start,
                                    freq=float(rng.uniform(-0.002, 0.002))))
            start += lane.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK) + 10
        return [lane], int(lane.bursts[-1].at) + 2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 200
    if seed_name == 'empty_windows':
        # noise of 100 LSB rms per part and no burst, so only the threshold decides each window
        lane = Lane(0, CLOCK_HZ / (2 * 3e6), 32, 2, 1, 0, 500, 0xA8, 1000.0 * np.sqrt(2), esno=20.0, fdelay=23,
                    markers={1: 13})
        start = 20
        for slot in range(EMPTY_WINDOWS):
            at = det.nominal_position(lane.markers[1], start, lane.fdelay)
            lane.bursts.append(Plan(lane.car, slot % 8, slot, at, 0, MC_QPSK, passes=False, present=False,
                                    start=start))
            start += 160
        return [lane], int(lane.bursts[-1].at) + 2000
    if seed_name == 'first_slot_early':
        # The marker is on the epoch's first sample and the slot starts at it, with W = 10 at F = 20, so the
        # span starts at sample 0. The preamble sits at the earliest searched offset, so the first symbol
        # needs sample -1.
        lane = Lane(3, CLOCK_HZ / (2 * 16e6), 64, 10, 1, 0, 1024, 0xB8, 6000, fdelay=20, markers={1: 1})
        at = 1.2
        lane.bursts = [Plan(3, 2, 0, at, 0, MC_QPSK, start=0),
                       Plan(3, 4, 1, at + 2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 150.6, 0,
                            MC_QPSK)]
        return [lane], int(lane.bursts[-1].at) + 2000
    if seed_name in ('refill_across_disable', 'refill_across_pulse'):
        # Each epoch but the last is disabled for 3 clocks (1 clock for the pulse), 0 to 2 clocks after a
        # header word is written, while the other six carriers write a word in each of the 6 clocks after that
        # word, so the refill of the word is held by writes through the disable and the enable. The last
        # epoch's burst must then run to END DONE on the same carrier.
        low = 1 if seed_name == 'refill_across_pulse' else 3
        helpers = [Lane(car, 16, 32, 2, 0, 600 + 64 * index, 64, 0x98, 3000, phase=(10 + index, 16))
                   for index, car in enumerate((0, 1, 2, 3, 5, 6))]
        epochs = []
        for sfn, wait in ((1, 0), (2, 1), (3, 2)):
            lane = Lane(4, 64, 32, 2, 2, 300, 256, 0x98, 6000, markers={sfn: 40}, count=203, cut=(203, wait, low),
                        phase=(57, 64))
            lane.bursts = [Plan(4, 1 + sfn, sfn, 80.3, 0, MC_QPSK, sfn=sfn)]
            epochs.append(lane)
        last = Lane(4, 64, 32, 2, 2, 300, 256, 0x98, 6000, markers={0: 40}, phase=(57, 64))
        last.bursts = [Plan(4, 6, 4, 80.6, 1, MC_QPSK, sfn=0)]
        last.count = int(last.bursts[0].at) + 2 * (last.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 100
        clocks = sum(lane.count * lane.period + 200 for lane in epochs + [last])
        for helper in helpers:
            helper.count = int(clocks // helper.period)
        return epochs + [last] + helpers, 0
    if seed_name in SHORT_DISABLES:
        # Carrier 2 and the helper carriers 0 and 5 fill every clock with a sample line, so a K line can hold
        # carrier 2 low for exactly one clock. Each cut epoch holds its first burst in a wait after its PRE run
        # across the disable, in the slot case with a second burst in the burst slot behind it, and the bursts of
        # the last epoch must complete.
        slot = seed_name == 'short_disable_slot'
        burst_samples = 2 * (64 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK))
        epochs = []
        for sfn, low, wait in ((1, 1, 'header' if slot else 'admission'), (2, 3 if slot else 1, 'header')):
            lane = Lane(2, 3, 64, 5, 1, 0, 1024, 0xA8, 6000, markers={sfn: 60 if sfn == 1 else 40}, phase=(0, 3))
            first = Plan(2, sfn, 2 * sfn - 2, 400.3 if sfn == 1 else 2000.3, 0, MC_QPSK, sfn=sfn)
            lane.bursts = [first]
            if slot:
                lane.bursts.append(Plan(2, sfn, 2 * sfn - 1, first.at + burst_samples + 150.6, 1, MC_QPSK, sfn=sfn))
            lane.count = (int(lane.bursts[-1].at) + 900) | 3
            lane.cut = (lane.count, 0, low)
            hold = int((lane.count - first.at - 2 * (64 + HDR_SYMBOLS)) * lane.period) + 2500
            if wait == 'header':
                first.hdelay = hold
            else:
                first.adelay = hold
            epochs.append(lane)
        last = Lane(2, 3, 64, 5, 1, 0, 1024, 0xA8, 6000, markers={3: 40}, phase=(0, 3))
        last.bursts = [Plan(2, 3, 4, 2000.3, 0, MC_QPSK, sfn=3)]
        if not slot:
            last.bursts.append(Plan(2, 3, 5, 2000.3 + burst_samples + 150.6, -1, MC_QPSK, sfn=3))
        last.count = int(last.bursts[-1].at) + burst_samples + 100
        clocks = sum(lane.count * lane.period + 200 for lane in epochs + [last])
        helpers = [Lane(car, 3, 32, 2, 0, rbase, 128, 0x98, 3000, count=int(clocks // 3), phase=(residue, 3))
                   for car, rbase, residue in ((0, 1024, 1), (5, 1152, 2))]
        return epochs + [last] + helpers, 0
    if seed_name == 'disable_in_result':
        # Each epoch but the last is disabled for 3 to 8 clocks after the engine's last read of its window and
        # before the result, and the next epoch's window starts before the E(c) that the cut window would have set.
        # The helper carriers 0, 5 and 6 fill the clocks between the samples of carrier 2, so every K line lands in
        # its own clock. The burst of the last epoch must complete.
        epochs = []
        for sfn, (before, low) in ((1, (35, 3)), (2, (27, 5)), (3, (19, 8))):
            lane = Lane(2, 4, 64, 2, 1, 0, 1024, 0xA8, 6000, markers={sfn: 40}, phase=(0, 4))
            lane.bursts = [Plan(2, sfn, 0, 400.3, 0, MC_QPSK, sfn=sfn)]
            _, s1 = det.span(window_start(lane, lane.bursts[0])[1], lane.l0, lane.win)
            delay = engine_clocks(lane) - before
            lane.count = (s1 | 3) + delay // 4
            lane.cut = (lane.count, delay % 4, low)
            epochs.append(lane)
        last = Lane(2, 4, 64, 2, 1, 0, 1024, 0xA8, 6000, markers={0: 40}, phase=(0, 4))
        last.bursts = [Plan(2, 4, 0, 400.6, 1, MC_QPSK, sfn=0)]
        last.count = int(last.bursts[0].at) + 2 * (last.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 100
        clocks = sum(lane.count * lane.period + 200 for lane in epochs + [last])
        helpers = [Lane(car, 4, 32, 2, 0, rbase, 128, 0x98, 3000, count=int(clocks // 4), phase=(residue, 4))
                   for car, rbase, residue in ((0, 1024, 1), (5, 1152, 2), (6, 1280, 3))]
        return epochs + [last] + helpers, 0
    if seed_name == 'disable_at_marker':
        # The window of the first epoch waits at the head of its queue for its marker, and carrier 2 is disabled for
        # the single clock after the marked sample, in which the head is taken with the marker still valid. The
        # helper carriers 0, 5 and 6 fill the clocks between the samples of carrier 2. The second epoch has a burst
        # where the first epoch's window would look for one.
        first = Lane(2, 4, 64, 2, 1, 0, 1024, 0xA8, 6000, markers={1: 60}, count=60, cut=(60, 0, 1), phase=(0, 4))
        first.bursts = [Plan(2, 1, 0, 400.3, 0, MC_QPSK, present=False, issue=20)]
        second = Lane(2, 4, 64, 2, 1, 0, 1024, 0xA8, 6000, markers={2: 40}, phase=(0, 4))
        second.bursts = [Plan(2, 2, 0, 400.3, 0, MC_QPSK, sfn=2)]
        second.count = int(second.bursts[0].at) + 2 * (64 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 100
        clocks = sum(lane.count * lane.period + 200 for lane in (first, second))
        helpers = [Lane(car, 4, 32, 2, 0, rbase, 128, 0x98, 3000, count=int(clocks // 4), phase=(residue, 4))
                   for car, rbase, residue in ((0, 1024, 1), (5, 1152, 2), (6, 1280, 3))]
        return [first, second] + helpers, 0
    if seed_name == 'window_after_disable':
        # The burst of the second epoch starts at the word where the burst of the first epoch left the carrier's
        # sample window, a word index that the new epoch's count reaches again. Both positions lie mid-word, so the
        # loop's jitter keeps them in it.
        burst_samples = 2 * (64 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK))
        first = Lane(2, 4, 64, 2, 1, 0, 1024, 0xA8, 6000, markers={1: 40})
        first.bursts = [Plan(2, 1, 0, 403.5, 0, MC_QPSK)]
        first.count = int(first.bursts[0].at) + burst_samples + 300
        first.disable_at = int(first.count * first.period) + 600
        word = (int(first.bursts[0].at + burst_samples) - 2) // 4
        second = Lane(2, 4, 64, 2, 1, 0, 1024, 0xA8, 6000, markers={2: 40})
        second.enable_at = first.disable_at + 300
        second.bursts = [Plan(2, 2, 0, 4 * word + 3.5, 0, MC_QPSK, sfn=2)]
        second.count = int(second.bursts[0].at) + burst_samples + 100
        return [first, second], 0
    if seed_name == 'l0_rewrite_past_pre':
        # Each epoch but the last is disabled after the PRE run of its burst, in the estimate wait and then while the
        # header is sent, and L0 and UWSEL of the next epoch are written halfway through the disable. The late header
        # answer holds the burst across the disable. The burst of the last epoch must complete. At 2.5 Msym/s the
        # engine's result comes long before the header samples, so Collect is not behind them.
        epochs = []
        for sfn, (l0, uwsel), (after, low) in ((1, (70, 3), (224, 24)), (2, (68, 0), (272, 40)), (3, (70, 3), (0, 0))):
            lane = Lane(2, 16, l0, 2, uwsel, 0, 1024, 0xA8, 6000, markers={sfn: 40}, rewrite=True)
            burst = Plan(2, sfn, 0, 400.3 if sfn == 1 else 1000.3, 0, MC_QPSK, sfn=sfn)
            lane.bursts = [burst]
            if not after:
                lane.count = int(burst.at) + 2 * (l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 100
            else:
                burst.hdelay = 3000
                lane.count = int(burst.at) + 2 * (l0 + HDR_SYMBOLS) - 1 + after // 16
                lane.cut = (lane.count, 0, low)
            epochs.append(lane)
        return epochs, 0
    if seed_name in READ_EDGES:
        # Carrier 1 keeps its second burst in the burst slot until the late header decision of its first, and
        # carrier 5 keeps its burst in the admission wait. Each stream stops while the held read is due, with
        # the oldest word the read needs just overwritten or one word short of that. A hold starts about
        # 4 rsize samples after the header of its burst, and the read is aimed about 3,000 clocks into it.
        rsize = 512
        words = rsize + 1 if seed_name == 'read_overwritten' else rsize
        burst_samples = 2 * (64 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK))
        slot_lane = Lane(1, 3, 64, 4, 2, 0, rsize, 0xB8, 6000, hold=(1, 'collect', words, HOLD_CLOCKS))
        first = Plan(1, 2, 0, 400.3, 0, MC_QPSK, passes=False)
        second = Plan(1, 3, 1, first.at + burst_samples + 150.6, 1, MC_QPSK)
        header_end = first.at + 2 * (64 + HDR_SYMBOLS)
        first.hdelay = int((second.at + 4 * rsize - header_end) * slot_lane.period) + 3000
        slot_lane.bursts = [first, second]
        slot_lane.count = int(second.at) + 4 * rsize + 600
        admission_lane = Lane(5, 3, 64, 4, 1, 600, rsize, 0xB8, 6000, hold=(0, 'payload', words, HOLD_CLOCKS))
        admission_lane.bursts = [Plan(5, 6, 0, 300.5, -1, MC_QPSK,
                                      adelay=int(4 * rsize * admission_lane.period) + 2750)]
        admission_lane.count = 300 + 2 * (64 + HDR_SYMBOLS) + 4 * rsize + 600
        return [slot_lane, admission_lane], 0
    if seed_name in LATER_EDGES:
        # The payload runs at the stream until trk's credits run out after 664 PAY symbols, the 664th the second of
        # its word pair. The stream goes on for about rsize words and stops with the first word that the payload
        # reads after the credits return just overwritten or one word short of that, and the credits return
        # 2,500 clocks into that hold.
        rsize = 512
        words = rsize + 1 if seed_name == 'later_read_overwritten' else rsize
        lane = Lane(5, 3, 64, 4, 1, 600, rsize, 0xB8, 6000, hold=(0, 'resume', words, 8000), credits=(664, 2500))
        lane.bursts = [Plan(5, 6, 0, 300.5, -1, MC_QPSK)]
        lane.count = 300 + 2 * (64 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 4 * rsize + 600
        return [lane], 0
    if seed_name == 'before_first':
        lane = Lane(1, CLOCK_HZ / (2 * 0.25e6), 32, 16, 2, 0, 128, 0x98, 6000, markers={1: 13})
        at = 29.3
        lane.bursts = [Plan(1, 2, 0, at, 0, MC_QPSK),
                       Plan(1, 3, 1, at + 2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(MC_QPSK)) + 150.6, 1,
                            MC_QPSK)]
        return [lane], int(lane.bursts[-1].at) + 2000
    return None


def case(seed_name, rng):
    lanes = []
    chosen = directed(seed_name, rng)
    if chosen is not None:
        return chosen
    if seed_name == 'overrun':
        lanes.append(Lane(0, 3, 64, 6, 0, 0, 512, 0xB8, 7000))
        lanes.append(Lane(2, 2, 48, 4, 1, 600, 400, 0xC9, 6000))
        lanes[0].bursts = [Plan(0, 1, 0, 400.3, 1, MC_QPSK), Plan(0, 1, 1, 2400.0, -2, MC_APSK),
                           Plan(0, 1, 2, 3600.7, 0, MC_QPSK, present=False, late=9000)]
        lanes[1].bursts = [Plan(2, 4, 0, 300.5, 0, MC_APSK), Plan(2, 4, 1, 1600.2, 1, MC_APSK, adelay=12000)]
        return lanes, 9000
    if seed_name == 'errors':
        lanes.append(Lane(1, 2, 64, 8, 2, 100, 700, 0xA8, 6000))
        lanes[0].bursts = [
            Plan(1, 3, 0, 500.25, 2, MC_APSK, passes=False, hdelay=80),
            Plan(1, 3, 1, 1600.5, -3, MC_QPSK, grant=False),
            Plan(1, 3, 2, 1650.5, 0, MC_QPSK, duplicate=True),
            Plan(1, 3, 3, 2800.0, 0, MC_QPSK, present=False),
            Plan(1, 3, 4, 3800.75, 1, MC_APSK, freq=0.004),
        ]
        return lanes, 6000
    count = int(rng.integers(1, 4))
    base = 0
    for index, car in enumerate(sorted(rng.choice(7, count, replace=False))):
        l0 = int(rng.choice([32, 48, 64, 96]))
        win = int(rng.integers(2, 12))
        lane = Lane(int(car), int(rng.choice([2, 3, 4, 6])), l0, win, int(rng.integers(0, 4)), base, 500,
                    int(0x80 + 16 * rng.integers(2, 5) + rng.integers(6, 10)), float(rng.uniform(3000, 9000)),
                    float(rng.uniform(12, 30)), fdelay=20 + 3 * int(car) % 8)
        base += 520
        at = 300.0 + rng.uniform(0, 40)
        for slot in range(int(rng.integers(2, 5))):
            mc = MC_QPSK if rng.random() < 0.5 else MC_APSK
            burst = Plan(int(car), int(rng.integers(0, 8)), slot, at, int(rng.integers(-win // 2, win // 2 + 1)), mc,
                         passes=rng.random() > 0.1, grant=rng.random() > 0.1, hdelay=int(rng.integers(10, 120)),
                         adelay=int(rng.integers(2, 40)), freq=float(rng.uniform(-0.005, 0.005)))
            lane.bursts.append(burst)
            at += 2 * (l0 + 32 + det.payload_symbols(mc)) + rng.uniform(20, 200)
        lanes.append(lane)
    return lanes, int(max(b.at for lane in lanes for b in lane.bursts)) + 2000


# STIMULUS AND MODEL

def window_start(lane, burst):
    """The window's start in symbols from its superframe marker, and its nominal preamble position."""
    marker = lane.markers.get(burst.sfn, 0)
    if burst.start is None:
        start = int(round((burst.at - marker - lane.fdelay) / 2.0)) + burst.start_error
    else:
        start = burst.start
    return start, det.nominal_position(marker, start, lane.fdelay)


def first_word(ri, rq, pos0, lane, phase):
    """Word of the oldest sample that a burst at pos0 reads first in phase 'collect' or 'payload', or in 'resume' the
    first word that its payload reads after trk's credits return."""
    track = det.Track(ri, rq, pos0, lane.l0, lane.loop)
    if phase == 'collect':
        return track.sample_span()[0] // 4
    for _ in range(lane.l0 + HDR_SYMBOLS):
        track.next()
    if phase == 'payload':
        return track.sample_span()[0] // 4
    for _ in range(lane.credits[0] - 1):
        track.next()
    return track.sample_span()[1] // 4 + 1


def word_pairs(positions):
    """Oldest and newest word that the symbol at each position reads."""
    return [(((pos >> 16) - 2) // 4, ((pos >> 16) + 2) // 4) for pos in positions]


def resume(lane, bst, store, release):
    """END code and last read clock of a payload that trk's credits stop after sent PAY symbols.

    The two-word sample window holds the words of the last symbol sent, so the next read is the word after them, and
    it comes after the release. A lost word ends the burst after the symbols that the window still serves.
    """
    sent = lane.credits[0]
    pairs = word_pairs(bst.track.positions[bst.l0 + HDR_SYMBOLS:])
    word = pairs[sent - 1][1] + 1
    served = next(k for k in range(sent, len(pairs)) if pairs[k][1] >= word)
    lost = store.overwritten_at(4 * word, lane.rsize)
    if lost is not None and abs(lost - release) < MARGIN:
        raise ValueError('resumed read of carrier %d is too close to an overrun' % lane.car)
    if lost is not None and lost < release:
        del bst.pay[served:]
        return det.END_ABORT, release
    finish = release + TRK_DELAY + RESUME_CLOCKS * (len(pairs) - sent)
    for later in range(word + 1, pairs[-1][1] + 1):
        lost = store.overwritten_at(4 * later, lane.rsize)
        if lost is not None and lost < finish + MARGIN:
            raise ValueError('resumed payload of carrier %d is too close to an overrun' % lane.car)
    return det.END_DONE, max(finish, store.word_written(4 * pairs[-1][1]) or finish)


def build(seed_name):
    # both read edge cases carry the same samples, so they differ only where their streams stop
    rng = gen.rng_for('det/' + ('read_edge' if seed_name in READ_EDGES
                                else 'later_read' if seed_name in LATER_EDGES else seed_name))
    lanes, length = case(seed_name, rng)
    for lane in lanes:
        lane.count = lane.count or length
    uw = gen.uw_table('uw_table')
    eta = 0x4000 if seed_name == 'empty_windows' else 0x3000
    lines = []
    clock = 0

    def emit(text, clocks=1):
        nonlocal clock
        lines.append(text)
        clock += clocks

    # configuration, with refused and read-back accesses on the UW table
    for u in range(4):
        for w in range(6):
            word = 0
            for k in range(16):
                word |= int(uw[u][16 * w + k]) << (2 * k)
            emit('T %04x %08x 0' % (8 * u + w, word), 3)
    emit('T %04x %08x 1' % (6, 0xFFFFFFFF), 3)
    emit('R %04x %08x 1' % (15, 0), 3)
    word = 0
    for k in range(16):
        word |= int(uw[2][16 + k]) << (2 * k)
    emit('R %04x %08x 0' % (17, word), 3)
    emit('T %04x %08x 1' % (0x40, 0), 3)
    emit('E %04x' % eta)
    if seed_name == 'catch_up':
        emit('L', 0)

    def car_line(lane, enable):
        return 'C %x %x %x %02x %02x %03x %03x %02x %02x' % (lane.car, enable, lane.uwsel, lane.l0, lane.win,
                                                             lane.rbase, lane.rsize, lane.loop, lane.fdelay)

    # a carrier's later epochs are enabled in mid-stream, after a disable of at least 300 clocks
    enabled_at, disabled_at = {}, {}
    for key, lane in enumerate(lanes):
        if any(other.car == lane.car for other in lanes[:key]):
            continue
        emit(car_line(lane, int(lane.enable_at == 0)))
        if lane.enable_at == 0:
            enabled_at[key] = clock
    emit('C 7 0 0 40 04 700 040 88 00')

    # trk's credits of the first burst run out after its sent-th PAY symbol
    for lane in lanes:
        if lane.credits:
            returned = HDR_SYMBOLS + lane.credits[0] - det.TRK_CREDITS
            if returned < 0 or lane.hold[0] != 0:
                raise ValueError('credit hold of carrier %d outside the payload of its first burst' % lane.car)
            emit('H %x %x' % (lane.car, returned), 0)
    sftime = int(rng.integers(0, 1 << 47))
    start_clock = clock
    emit('S 1 %012x' % sftime)
    sftimes = {1: sftime}
    strobe_clocks = {1: [start_clock]}

    def begin(lane):
        return lane.enable_at + 100 if lane.enable_at else 0

    # per clock sample arrivals, one carrier per clock
    signals = {key: lane_signal(rng, lane, lane.count, uw) for key, lane in enumerate(lanes)}

    # a held stream stops after the last sample of its edge word
    held = {}
    for key, lane in enumerate(lanes):
        if lane.hold:
            index, phase, words, clocks = lane.hold
            ri, rq = (np.asarray(part, dtype=np.int64) for part in signals[key])
            acq = det.acquire(ri, rq, window_start(lane, lane.bursts[index])[1], lane.l0, lane.win, uw[lane.uwsel],
                              eta)
            held[key] = (4 * (first_word(ri, rq, acq.pos0, lane, phase) + words) - 1, clocks)
    arrivals = []
    releases = []                        # (clock, lane) of the credit returns
    quick = set()                        # (lane, enable) of the switches made in the clock of a sample
    rewrites = []                        # (clock, lane, FIELDS) of the fields written while the carrier is disabled
    for key, lane in enumerate(lanes):
        if lane.phase is None:
            offset = int(rng.integers(0, int(lane.period)))
        else:
            residue, modulus = lane.phase
            offset = (residue - begin(lane)) % modulus
        last, pause = held.get(key, (lane.count, 0))
        for n in range(1, lane.count + 1):
            at = int(offset + n * lane.period) + begin(lane) + (pause if n > last else 0)
            arrivals.append((at, lane.car, n, key))
        if lane.credits:
            releases.append((int(offset + last * lane.period) + begin(lane) + lane.credits[1], key))
        if lane.cut:
            sample, wait, *low = lane.cut
            lane.disable_at = int(offset + sample * lane.period) + begin(lane) + 1 + wait
            lanes[key + 1].enable_at = lane.disable_at + (low[0] if low else 300)
            if lane.rewrite:
                rewrites.append(((lane.disable_at + lanes[key + 1].enable_at) // 2, key + 1, FIELDS))
            elif low and low[0] < 300:
                quick.update({(key, 0), (key + 1, 1)})
    arrivals.sort()
    switches = sorted([(lane.enable_at, key, 1) for key, lane in enumerate(lanes) if lane.enable_at and not lane.aim]
                      + [(lane.disable_at, key, 0) for key, lane in enumerate(lanes) if lane.disable_at] + rewrites)

    # aimed enables in consecutive clocks around their strobe, a K line for the strobe's own clock
    aimed = {}
    for key, lane in enumerate(lanes):
        if lane.aim:
            sfn, j = lane.aim
            aimed.setdefault(sfn, {}).setdefault(lane.enable_at - j, []).append((j, key))
    groups = []
    for sfn, by_clock in aimed.items():
        if len(by_clock) != 1:
            raise ValueError('enables aimed at more than one strobe of number %d' % sfn)
        (at, members), = by_clock.items()
        offsets = [j for j, _ in members]
        if any(offsets.count(j) > 1 for j in offsets if j != 0):
            raise ValueError('two carriers enabled by C lines in one clock')
        groups.append((at + min(offsets, default=0), sfn, members))
    groups.sort()

    # later strobes lead every carrier's marker of that superframe by 20 samples
    strobes = []
    for sfn in sorted({number for lane in lanes for number in lane.markers} - {1} - set(aimed)):
        at = min(int((lane.markers[sfn] - 20) * lane.period) + begin(lane) for lane in lanes if sfn in lane.markers)
        strobes.append((at, sfn))
    strobes.sort()

    # windows ahead of their bursts: (clock to issue, line, plan)
    pending = []
    for lane in lanes:
        for burst in lane.bursts:
            start, p0 = window_start(lane, burst)
            issue_sample = burst.issue or max(p0 - 2 * lane.win - 40, lane.markers[burst.sfn] + 1)
            pending.append([int(issue_sample * lane.period) + burst.late + begin(lane), lane.car, burst, start])
    pending.sort(key=lambda item: item[0])
    disabled_window_at = arrivals[len(arrivals) // 3][0]

    stores = {key: det.Samples(lane.count, lane.jump_at, lane.jump) for key, lane in enumerate(lanes)}
    marks = {key: {count: sfn for sfn, count in lane.markers.items()} for key, lane in enumerate(lanes)}
    window_clock = {}
    released = {}
    last = 0
    index = 0
    for target, car, n, key in arrivals:
        attached = []
        while releases and releases[0][0] <= target:
            at, freed = releases.pop(0)
            gap = at - last - 1
            if gap > 0:
                emit('W %x' % gap, gap)
            last = at
            released[freed] = clock
            emit('U %x %x' % (lanes[freed].car, det.TRK_CREDITS))
        while switches and switches[0][0] <= target:
            at, switched, enable = switches.pop(0)
            if (switched, enable) in quick:
                attached.append((switched, enable))
                continue
            gap = at - last - 1
            if gap > 0:
                emit('W %x' % gap, gap)
            last = at
            if enable == FIELDS:
                emit(car_line(lanes[switched], 0))
                continue
            (enabled_at if enable else disabled_at)[switched] = clock
            emit(car_line(lanes[switched], enable))
        while groups and groups[0][0] <= target:
            at, sfn, members = groups.pop(0)
            gap = at - last - 1
            if gap > 0:
                emit('W %x' % gap, gap)
            last = at
            offsets = [j for j, _ in members]
            for offset in range(min(offsets + [0]), max(offsets + [0]) + 1):
                keys = [key for j, key in members if j == offset]
                if offset == 0:
                    for key in keys:
                        enabled_at[key] = clock
                        emit('K %x 1' % lanes[key].car, 0)
                    sftimes[sfn] = (sftime + clock - start_clock) & ((1 << 48) - 1)
                    strobe_clocks.setdefault(sfn, []).append(clock)
                    emit('S %x %012x' % (sfn, sftimes[sfn]))
                elif keys:
                    enabled_at[keys[0]] = clock
                    emit(car_line(lanes[keys[0]], 1))
                else:
                    emit('W 1')
        while strobes and strobes[0][0] <= target:
            _, sfn = strobes.pop(0)
            sftimes[sfn] = (sftime + clock - start_clock) & ((1 << 48) - 1)
            strobe_clocks.setdefault(sfn, []).append(clock)
            emit('S %x %012x' % (sfn, sftimes[sfn]))
        while index < len(pending) and pending[index][0] <= target:
            _, wcar, burst, start = pending[index]
            emit('B %x %x %03x %06x %04x %02x %x' % (wcar, burst.vno, burst.slot, start & 0xFFFFFF,
                                                     0xFFFF, 0xFF, burst.sfn))
            window_clock[id(burst)] = clock
            index += 1
        if disabled_window_at is not None and target >= disabled_window_at:
            emit('B 7 5 001 000010 0400 ff 1')
            disabled_window_at = None
        gap = target - last - 1
        if gap > 0:
            emit('W %x' % gap, gap)
        last = target

        # A K line changes only the enable, in the clock of the sample line after it.
        for switched, enable in attached:
            (enabled_at if enable else disabled_at)[switched] = clock
            emit('K %x %x' % (lanes[switched].car, enable), 0)
        i, q = signals[key][0][n], signals[key][1][n]
        sfn = marks[key].get(n)
        stores[key].put(n, int(i), int(q), clock)
        emit('M %x %s %s %08x %x %x' % (car, fx.hexw(i, 16), fx.hexw(q, 16), stores[key].real(n) & det.COUNT_MASK,
                                        int(sfn is not None), sfn or 0))
    emit('W %x' % 20000, 20000)
    return lanes, lines, stores, window_clock, uw, eta, sftimes, (enabled_at, disabled_at, strobe_clocks, released)


def run_model(lanes, stores, window_clock, uw, eta, sftimes, switching):
    symbols, contexts, responses = [], [], []
    events = {}
    outcomes = {}                        # per plan: (event on det_evt1 or None, end code or None, acquisition)

    def count(port, vno, code):
        events[(port, vno, code)] = events.get((port, vno, code), 0) + 1

    count(0, 5, det.EVT_CAR_DISABLED)
    enabled_at, disabled_at, strobe_clocks, released = switching
    idle = {}                            # per carrier, the clock its context is idle again
    for key, lane in enumerate(lanes):
        store = stores[key]
        end_previous = None              # E(c) of this epoch, with the clock it is unset
        free_at = idle.get(lane.car, 0)  # a burst of the last epoch can hold the context into this one
        disabled = disabled_at.get(key)
        taken = []                       # earliest clock the engine can take each queued window
        for burst in lane.bursts:
            arrival = window_clock[id(burst)]
            if arrival <= enabled_at[key] or arrival >= disabled_at.get(key, arrival + 1):
                raise ValueError('window %d of carrier %d arrives while it is disabled' % (burst.slot, lane.car))
            start, p0 = window_start(lane, burst)
            s0, s1 = det.span(p0, lane.l0, lane.win)

            # queue of 4 per carrier, decided only with a margin on every queued window
            surely = sum(1 for t in taken if t > arrival + MARGIN)
            maybe = sum(1 for t in taken if t > arrival - MARGIN)
            if (surely >= det.QUEUE_DEPTH) != (maybe >= det.QUEUE_DEPTH):
                raise ValueError('window %d of carrier %d is too close to a full queue' % (burst.slot, lane.car))
            if surely >= det.QUEUE_DEPTH:
                count(0, burst.vno, det.EVT_PLAN_CONFLICT)
                outcomes[id(burst)] = (None, None, None)
                continue
            count(0, burst.vno, det.EVT_WINDOW)
            head = max(arrival, taken[-1] if taken else 0)

            # a disable while the window waits at the head for its span misses its marker entry
            written = store.word_written(s1)
            if disabled is not None and head + HEAD_SLACK <= disabled and (written is None or disabled < written):
                taken.append(disabled)
                count(1, burst.vno, det.EVT_CAR_DISABLED)
                outcomes[id(burst)] = (det.EVT_CAR_DISABLED, None, None)
                continue
            ready = max(head, written)
            lost = store.overwritten_at(s0, lane.rsize)

            # a window whose marker was missed leaves at once, unread
            if det.marker_missed(strobe_clocks.get(burst.sfn, []), enabled_at[key], head):
                if any(enabled_at[key] < at and abs(at - head) < MARGIN for at in strobe_clocks.get(burst.sfn, [])):
                    raise ValueError('window %d of carrier %d is too close to a strobe' % (burst.slot, lane.car))
                taken.append(head)
                count(1, burst.vno, det.EVT_CAR_DISABLED)
                outcomes[id(burst)] = (det.EVT_CAR_DISABLED, None, None)
                continue

            # the engine also takes a window whose span is already partly overwritten
            taken.append(max(head, lost) if lost is not None and lost < ready else ready)

            # With no window of another carrier to wait for, the engine's result comes about engine_clocks after the
            # span is written, and a disable is placed against it without the margin.
            result = taken[-1] + engine_clocks(lane)
            alone = not any(other.bursts for other in lanes if other.car != lane.car)
            cut = alone and disabled is not None and taken[-1] <= disabled <= result - ENGINE_SLACK
            late = alone and disabled is not None and disabled >= result + ENGINE_SLACK
            if disabled is not None and not cut and not late and taken[-1] > disabled - MARGIN:
                raise ValueError('window %d of carrier %d is too close to its disable' % (burst.slot, lane.car))

            if end_previous is not None and det.before(store.real(s0), end_previous[0]):
                aged = end_previous[1]
                if aged is not None and abs(aged - taken[-1]) < MARGIN:
                    raise ValueError('window %d of carrier %d is too close to the end of E(c)' % (burst.slot, lane.car))
                if aged is None or aged > taken[-1]:
                    count(1, burst.vno, det.EVT_PLAN_CONFLICT)
                    outcomes[id(burst)] = (det.EVT_PLAN_CONFLICT, None, None)
                    continue
            if lost is not None and lost != det.BEFORE_FIRST and abs(lost - ready) < MARGIN:
                raise ValueError('window %d of carrier %d is too close to an overrun' % (burst.slot, lane.car))
            if lost is not None and lost < ready:
                count(1, burst.vno, det.EVT_OVERRUN)
                outcomes[id(burst)] = (det.EVT_OVERRUN, None, None)
                continue

            # a disable from the pick to the result starts a new epoch, so the result is dropped
            if cut:
                count(1, burst.vno, det.EVT_CAR_DISABLED)
                outcomes[id(burst)] = (det.EVT_CAR_DISABLED, None, None)
                continue
            acq = det.acquire(store.ri, store.rq, p0, lane.l0, lane.win, uw[lane.uwsel], eta)
            if not acq.detect:
                count(1, burst.vno, det.EVT_NO_DETECT)
                outcomes[id(burst)] = (det.EVT_NO_DETECT, None, acq)
                continue
            count(1, burst.vno, det.EVT_DETECT)
            end = acq.n_det + 2 * lane.l0
            end_previous = (store.real(end), store.end_aged_at(end, lane.rsize))
            window = det.Window(lane.car, burst.vno, burst.slot, start, 0xFFFF, 0xFF, burst.sfn)
            track = det.Track(store.ri, store.rq, acq.pos0, lane.l0, lane.loop)

            started = max(free_at, result if late else taken[-1])
            header_end = store.word_written(acq.n_det + 2 * (lane.l0 + HDR_SYMBOLS) + 4)
            past_pre = (disabled is not None and header_end is not None
                        and disabled - lane.l0 - PRE_SLACK
                        >= max(header_end, started + COLLECT_CLOCKS * (lane.l0 + HDR_SYMBOLS)))

            # a burst that waited in the burst slot across a disable is dropped when it starts
            if disabled is not None and not past_pre and taken[-1] < disabled < started + MARGIN:
                if started - disabled < MARGIN:
                    raise ValueError('burst %d of carrier %d starts too close to its disable' % (burst.slot, lane.car))
                count(1, burst.vno, det.EVT_CAR_DISABLED)
                outcomes[id(burst)] = (det.EVT_DETECT, None, acq)
                free_at = started
                continue

            # a first word overwritten when the context starts the burst drops it in Collect, and a first symbol
            # before the carrier's first sample always does
            lost = store.overwritten_at(track.sample_span()[0], lane.rsize)
            if lost is not None and lost != det.BEFORE_FIRST and abs(lost - started) < MARGIN:
                raise ValueError('burst %d of carrier %d is too close to an overrun in Collect' % (burst.slot, lane.car))
            if lost is not None and lost < started:
                count(1, burst.vno, det.EVT_OVERRUN)
                outcomes[id(burst)] = (det.EVT_DETECT, None, acq)
                continue

            # a disable before the last header word is written drops the burst in Collect
            if disabled is not None and not past_pre and (header_end is None or header_end > disabled - MARGIN):
                if disabled - taken[-1] < MARGIN or (header_end is not None and header_end - disabled < MARGIN):
                    raise ValueError('burst %d of carrier %d is too close to its disable' % (burst.slot, lane.car))
                count(1, burst.vno, det.EVT_CAR_DISABLED)
                outcomes[id(burst)] = (det.EVT_DETECT, None, acq)
                continue
            bst = det.Burst(window, acq, lane.l0, uw[lane.uwsel], sftimes[burst.sfn], track)
            det.collect(bst)
            contexts.append(bst.context())
            responses.append((lane.car, int(burst.passes), burst.mc, int(burst.grant), burst.hdelay, burst.adelay))

            # the header wait and admission wait hold the payload
            collect_end = max(free_at, store.word_written(min((bst.track.pos >> 16) + 2, len(store.clock) - 9)) or 0)
            answer = collect_end + lane.l0 + LRE_EST_DELAY + 40 + burst.hdelay + burst.adelay
            end_clock = answer
            if not burst.passes:
                code = det.END_REJECT
            elif not burst.grant:
                code = det.END_DENY
            elif disabled is not None and disabled < answer + MARGIN:
                # a disable in the waits after the PRE run, however short, ends the burst as its payload starts
                if not past_pre or answer - disabled < MARGIN:
                    raise ValueError('burst %d of carrier %d is too close to its disable' % (burst.slot, lane.car))
                code = det.END_ABORT
            else:
                first = (bst.track.pos >> 16) - 2
                lost = store.overwritten_at(first, lane.rsize)
                if lost is not None and abs(lost - answer) < MARGIN:
                    raise ValueError('burst %d of carrier %d is too close to an overrun' % (burst.slot, lane.car))
                if lost is not None and lost < answer:
                    code = det.END_ABORT
                else:
                    det.payload(bst, burst.mc)
                    code = det.END_DONE
                    end_clock = max(answer, store.word_written((bst.track.pos >> 16) + 2) or answer)
                    if lane.credits:
                        code, end_clock = resume(lane, bst, store, released[key])
            for kind, last, i, q, tag in det.stream(bst, code):
                symbols.append((lane.car, kind, last, i, q, tag))
            outcomes[id(burst)] = (det.EVT_DETECT, code, acq)
            free_at = end_clock + len(bst.pay) // 4
        idle[lane.car] = free_at
    return symbols, contexts, responses, events, outcomes


# POINTS OF THE DIRECTED CASES

def require(condition, text):
    if not condition:
        raise ValueError('case misses its point: ' + text)


def check_point(seed_name, lanes, stores, window_clock, events, outcomes, contexts, switching, symbols):
    enabled_at, disabled_at, _, released = switching
    if seed_name == 'full_queue':
        bursts = lanes[0].bursts
        require(len({window_clock[id(b)] for b in bursts}) == 5, 'five windows in five clocks')
        require(events.get((0, 6, det.EVT_PLAN_CONFLICT)) == 1, 'the fifth window refused on VNO 6')
        require(not any(port == 1 and vno == 6 for port, vno, _ in events), 'no engine event for the fifth')
        for burst in bursts[:4]:
            require(events.get((0, burst.vno, det.EVT_WINDOW)) == 1, 'window of VNO %d queued' % burst.vno)
            require(outcomes[id(burst)][0] == det.EVT_DETECT, 'queued burst %d detected' % burst.slot)
    elif seed_name == 'straddle':
        lane = lanes[0]
        middle = lane.bursts[1]
        boundary = lane.markers[2]
        acq = outcomes[id(middle)][2]
        require(outcomes[id(middle)][0] == det.EVT_DETECT, 'straddling burst detected')
        require(acq.n_det < boundary < acq.n_det + 2 * lane.l0, 'preamble straddles the marker')
        require(window_clock[id(middle)] > stores[0].word_written(boundary), 'window after the new marker')
        require([(c[7], c[8]) for c in contexts] == [(1, contexts[0][8]), (1, contexts[0][8]), (2, contexts[2][8])]
                and contexts[0][8] != contexts[2][8], 'contexts carry their own superframe and strobe time')
    elif seed_name == 'slow_and_fast':
        slow, fast = lanes
        slow_burst = slow.bursts[0]
        slow_arrival = window_clock[id(slow_burst)]
        _, p0 = window_start(slow, slow_burst)
        slow_ready = stores[0].word_written(p0 + 2 * slow.win + 2 * slow.l0 - 1)
        served = 0
        for burst in fast.bursts:
            _, f0 = window_start(fast, burst)
            fast_ready = stores[1].word_written(f0 + 2 * fast.win + 2 * fast.l0 - 1)
            lost = stores[1].overwritten_at(f0 - 2 * fast.win - 1, fast.rsize)
            if slow_arrival < window_clock[id(burst)] and lost < slow_ready:
                served += 1
            require(fast_ready is not None, 'fast span written')
        require(served >= 3, 'fast windows that must be served while the slow window is open')
        require(outcomes[id(slow_burst)][:2] == (det.EVT_DETECT, det.END_DENY), 'slow burst detected')
        require(all(outcomes[id(b)][:2] == (det.EVT_DETECT, det.END_DONE) for b in fast.bursts), 'fast bursts done')
        require(not any(code == det.EVT_OVERRUN for _, _, code in events), 'no overrun')
    elif seed_name == 'fast_carrier':
        lane = lanes[0]
        busy = sum(2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(b.mc)) for b in lane.bursts)
        span = lane.bursts[-1].at + 2 * (lane.l0 + HDR_SYMBOLS + det.payload_symbols(lane.bursts[-1].mc)) \
            - lane.bursts[0].at
        require(lane.period == CLOCK_HZ / (2 * 16e6) and busy >= 0.98 * span, 'full load at 16 Msym/s')
        require(all(outcomes[id(b)][:2] == (det.EVT_DETECT, det.END_DONE) for b in lane.bursts), 'all bursts done')
        require(not any(code == det.EVT_OVERRUN for _, _, code in events), 'no overrun')
    elif seed_name == 'catch_up':
        lane = lanes[0]
        words = 0
        for burst in lane.bursts:
            require(outcomes[id(burst)][:2] == (det.EVT_DETECT, det.END_DONE), 'burst %d done' % burst.slot)
            track = det.Track(stores[0].ri, stores[0].rq, outcomes[id(burst)][2].pos0, lane.l0, lane.loop)
            for _ in range(lane.l0 + HDR_SYMBOLS + det.payload_symbols(burst.mc)):
                track.next()
            first = [((pos >> 16) - 2) >> 2 for pos in track.positions[lane.l0 + HDR_SYMBOLS:]]
            words += sum(1 for k in range(len(first) - 2) if first[k] == first[k + 2])
        require(lane.period == CLOCK_HZ / (2 * 16e6) and words >= 4, 'payload words holding three symbols')
        require(all(burst.adelay >= 1000 for burst in lane.bursts), 'payloads start behind their samples')
        require(not any(code == det.EVT_OVERRUN for _, _, code in events), 'no overrun')
    elif seed_name == 'low_level':
        for lane in lanes:
            noise = lane.amplitude / np.sqrt(2 * 10 ** (lane.esno / 10.0))
            require(128 <= noise < 2 * 128 and lane.amplitude ** 2 / 2 ** 14 < 64, 'low input, noise of 128 LSB')
            for burst in lane.bursts:
                expected = det.EVT_DETECT if burst.present else det.EVT_NO_DETECT
                require(outcomes[id(burst)][0] == expected, 'burst %d of carrier %d' % (burst.slot, lane.car))
    elif seed_name == 'reenable':
        first, second = lanes
        ends = [outcomes[id(b)][2].n_det + 2 * first.l0 for b in first.bursts]
        early = second.bursts[0]
        require(det.span(window_start(second, early)[1], second.l0, second.win)[0] < 0
                and outcomes[id(early)] == (det.EVT_OVERRUN, None, None),
                'a span before the first sample of the new epoch ends as an overrun')
        require(all(outcomes[id(b)][:2] == (det.EVT_DETECT, det.END_DONE) for b in first.bursts + second.bursts[1:]),
                'every other burst of both epochs done')
        for burst in second.bursts[1:]:
            s0, _ = det.span(window_start(second, burst)[1], second.l0, second.win)
            require(det.before(s0, ends[-1]), 'a new span lies before the last end of the first epoch')
        require(stores[0].end_aged_at(ends[-1], first.rsize) is None, 'E(c) of the first epoch set at the disable')
        require(second.enable_at - first.disable_at >= 300, 'disabled for 300 clocks')
    elif seed_name == 'enable_at_strobe':
        enabled_at, _, strobe_clocks, _ = switching
        require(len(strobe_clocks[2]) == 1, 'one strobe of number 2')
        for key, lane in enumerate(lanes):
            sfn, j = lane.aim
            *early, late = lane.bursts
            require(sfn == 2 and enabled_at[key] - strobe_clocks[2][0] == j,
                    'carrier %d enabled in clock P%+d of strobe 2' % (lane.car, j))
            require(all(b.sfn == 2 and window_clock[id(b)] > strobe_clocks[2][0] for b in early)
                    and late.sfn == 3, 'windows of carrier %d in superframes 2 and 3' % lane.car)
            if j < 0:
                require(all(outcomes[id(b)][:2] == (det.EVT_DETECT, det.END_DONE) for b in early),
                        'superframe 2 of carrier %d marked and its burst done' % lane.car)
            else:
                vno = early[0].vno
                require(len(early) == 2 and all(outcomes[id(b)] == (det.EVT_CAR_DISABLED, None, None) for b in early),
                        'both windows of superframe 2 of carrier %d dropped' % lane.car)
                require(sorted((port, code, number) for (port, v, code), number in events.items() if v == vno)
                        == [(0, det.EVT_WINDOW, 2), (1, det.EVT_CAR_DISABLED, 2)],
                        'only WINDOW and CAR_DISABLED for them')
                require(not any(c[1] == vno for c in contexts), 'no burst context for them')
            require(outcomes[id(late)][:2] == (det.EVT_DETECT, det.END_DONE),
                    'burst of superframe 3 on carrier %d done' % lane.car)
    elif seed_name == 'disable_in_collect':
        *cut, last = lanes
        for lane in cut:
            burst = lane.bursts[0]
            header = outcomes[id(burst)][2].n_det + 2 * lane.l0
            require(lane.cut[0] % 4 == 3 and header < lane.cut[0] < header + 2 * HDR_SYMBOLS,
                    'epoch of burst %d ends at a word of its header' % burst.slot)
            require(outcomes[id(burst)][:2] == (det.EVT_DETECT, None)
                    and events.get((1, burst.vno, det.EVT_CAR_DISABLED)) == 1,
                    'burst %d detected and dropped at the disable' % burst.slot)
        require(not any(c[1] != last.bursts[0].vno for c in contexts), 'no context for a burst cut in Collect')
        require(outcomes[id(last.bursts[0])][:2] == (det.EVT_DETECT, det.END_DONE), 'burst after the last enable done')
    elif seed_name == 'quiet_carrier':
        lane = lanes[0]
        store = stores[0]
        first, second = lane.bursts
        end = outcomes[id(first)][2].n_det + 2 * lane.l0
        s0, _ = det.span(window_start(lane, second)[1], lane.l0, lane.win)
        require(det.before(store.real(s0), store.real(end)), 's0 - E(c) has the sign bit set')
        require(store.end_aged_at(end, lane.rsize) < store.word_written(lane.jump_at), 'E(c) unset before the jump')
        require(lane.jump_at > outcomes[id(first)][2].n_det + 2 * (lane.l0 + HDR_SYMBOLS
                                                                     + det.payload_symbols(first.mc)) + 100,
                'first burst read completely before the jump')
        require(all(outcomes[id(b)][:2] == (det.EVT_DETECT, det.END_DONE) for b in lane.bursts), 'both bursts done')
    elif seed_name == 'missed_marker':
        lane = lanes[0]
        missed, kept = lane.bursts
        require(window_clock[id(missed)] > enabled_at[0], 'missed window arrives with the carrier enabled')
        require(outcomes[id(missed)][0] == det.EVT_CAR_DISABLED, 'window of a missed marker dropped')
        require(sorted((port, code) for port, vno, code in events if vno == missed.vno)
                == [(0, det.EVT_WINDOW), (1, det.EVT_CAR_DISABLED)], 'only WINDOW and CAR_DISABLED for it')
        require(outcomes[id(kept)][:2] == (det.EVT_DETECT, det.END_DONE), 'the window behind it detects and completes')
    elif seed_name in ('narrow_window_slow', 'narrow_window_fast'):
        lane = lanes[0]
        reach = narrow_spread(CLOCK_HZ / (2 * lane.period))
        offsets = [b.at - window_start(lane, b)[1] for b in lane.bursts]
        require(lane.win == 1 and min(offsets) <= -reach + 1e-9 and max(offsets) >= reach - 1e-9
                and 2 * lane.win >= reach, 'W = 1 covers preambles at both ends of the spread')
        require(all(outcomes[id(b)][:2] == (det.EVT_DETECT, det.END_DONE) for b in lane.bursts), 'all bursts done')
        for burst in lane.bursts:
            acq = outcomes[id(burst)][2]
            require(abs(acq.n_det + acq.delta / 256.0 - burst.at) < 1.0, 'burst %d found at its preamble' % burst.slot)
    elif seed_name == 'empty_windows':
        lane = lanes[0]
        noise = lane.amplitude / np.sqrt(2 * 10 ** (lane.esno / 10.0))
        codes = [outcomes[id(b)][0] for b in lane.bursts]
        require(abs(noise - 100) < 1 and not any(b.present for b in lane.bursts), 'noise of 100 LSB, no burst')
        require(codes.count(det.EVT_DETECT) >= 4 and codes.count(det.EVT_NO_DETECT) >= 4,
                'empty windows both detected and not detected')
        require(all(outcomes[id(b)][1] in (None, det.END_REJECT) for b in lane.bursts), 'no header passes')
    elif seed_name == 'first_slot_early':
        lane = lanes[0]
        first, second = lane.bursts
        start, p0 = window_start(lane, first)
        s0, _ = det.span(p0, lane.l0, lane.win)
        acq = outcomes[id(first)][2]
        require(lane.markers[1] == 1 and start == 0 and s0 == 0, 'span of the first slot starts at sample 0')
        require(first.at - p0 >= -2 * lane.win, 'first preamble inside the searched offsets')
        require(acq is not None and acq.n_det - p0 == -2 * lane.win, 'first burst found at the earliest offset')
        track = det.Track(stores[0].ri, stores[0].rq, acq.pos0, lane.l0, lane.loop)
        require(track.sample_span()[0] < 0, 'first symbol reads a word before the first sample')
        require(lane.count < 4 * lane.rsize, 'region never filled, so the negative test applies')
        require(outcomes[id(first)][:2] == (det.EVT_DETECT, None)
                and sorted((port, code) for port, vno, code in events if vno == first.vno)
                == [(0, det.EVT_WINDOW), (1, det.EVT_DETECT), (1, det.EVT_OVERRUN)], 'first burst dropped in Collect')
        require(not any(c[1] == first.vno for c in contexts), 'no burst context for the first burst')
        require(outcomes[id(second)][:2] == (det.EVT_DETECT, det.END_DONE), 'second burst done')
    elif seed_name in ('refill_across_disable', 'refill_across_pulse'):
        cut = [lane for lane in lanes if lane.cut]
        last = lanes[len(cut)]
        writes = set()
        for store in stores.values():
            written = store.clock[3::4]
            writes.update(int(clock) + 1 for clock in written[written >= 0])
        for key, lane in enumerate(cut):
            burst = lane.bursts[0]
            header = outcomes[id(burst)][2].n_det + 2 * lane.l0
            sample, wait, low = lane.cut
            word = stores[key].word_written(sample)
            require(sample % 4 == 3 and header < sample < header + 2 * HDR_SYMBOLS,
                    'epoch of burst %d ends at a word of its header' % burst.slot)
            require(disabled_at[key] == word + wait and enabled_at[key + 1] == disabled_at[key] + low
                    and low == (1 if seed_name == 'refill_across_pulse' else 3),
                    'carrier low for %d clocks from %d clocks after the word' % (low, wait))
            require(all(clock in writes for clock in range(word, enabled_at[key + 1] + 2)),
                    'a write in every clock from the word to the clock after the enable')
            require(outcomes[id(burst)][:2] == (det.EVT_DETECT, None)
                    and sorted((port, code) for port, vno, code in events if vno == burst.vno)
                    == [(0, det.EVT_WINDOW), (1, det.EVT_DETECT), (1, det.EVT_CAR_DISABLED)],
                    'burst %d detected and dropped once, at the disable' % burst.slot)
        require(not any(c[1] != last.bursts[0].vno for c in contexts), 'no context for a burst cut in Collect')
        require(outcomes[id(last.bursts[0])][:2] == (det.EVT_DETECT, det.END_DONE), 'burst after the last enable done')
    elif seed_name in SHORT_DISABLES:
        cut = [lane for lane in lanes if lane.cut]
        last = lanes[len(cut)]
        for key, lane in enumerate(cut):
            first, *waiting = lane.bursts
            low = lane.cut[2]
            disabled = disabled_at[key]
            require(enabled_at[key + 1] - disabled == low and low <= 3, 'carrier low for %d clocks' % low)
            require(all(window_clock[id(b)] < disabled for b in lane.bursts), 'windows of the epoch before its disable')

            # the disable falls after the first burst's PRE run, inside the wait that the response holds
            header = stores[key].word_written(outcomes[id(first)][2].n_det + 2 * (lane.l0 + HDR_SYMBOLS) + 4)
            pre_end = header + lane.l0
            if first.adelay > first.hdelay:
                opened = pre_end + LRE_EST_DELAY + 2 * HDR_SYMBOLS + first.hdelay
                closed = opened + first.adelay
            else:
                opened = pre_end + LRE_EST_DELAY
                closed = opened + 2 * HDR_SYMBOLS + first.hdelay
            require(first.passes and first.grant and opened + 500 < disabled < closed - MARGIN,
                    'disable inside the %s wait of burst %d' % ('admission' if first.adelay > first.hdelay
                                                                else 'header', first.slot))
            require(outcomes[id(first)][:2] == (det.EVT_DETECT, det.END_ABORT)
                    and any(c[2] == first.slot for c in contexts), 'burst %d ends with END ABORT' % first.slot)
            for burst in waiting:
                require(outcomes[id(burst)][:2] == (det.EVT_DETECT, None)
                        and not any(c[2] == burst.slot for c in contexts),
                        'burst %d detected before the disable and dropped at its start' % burst.slot)
            require(sorted((port, code, number) for (port, vno, code), number in events.items() if vno == first.vno)
                    == sorted([(0, det.EVT_WINDOW, 1 + len(waiting)), (1, det.EVT_DETECT, 1 + len(waiting))]
                              + [(1, det.EVT_CAR_DISABLED, len(waiting))] * bool(waiting)),
                    'only WINDOW, DETECT and CAR_DISABLED for VNO %d' % first.vno)
        require(all(outcomes[id(b)][:2] == (det.EVT_DETECT, det.END_DONE) for b in last.bursts),
                'bursts of the last epoch done')
    elif seed_name == 'disable_in_result':
        cut = [lane for lane in lanes if lane.cut]
        last = lanes[len(cut)]
        for key, lane in enumerate(cut):
            burst = lane.bursts[0]
            p0 = window_start(lane, burst)[1]
            _, s1 = det.span(p0, lane.l0, lane.win)
            ready = stores[key].word_written(s1)
            low = enabled_at[key + 1] - disabled_at[key]
            require(3 <= low <= 8, 'carrier low for %d clocks, 3 to 8' % low)
            require(engine_clocks(lane) - 40 <= disabled_at[key] - ready <= engine_clocks(lane) - ENGINE_SLACK,
                    'disable of epoch %d within the last 40 clocks before the estimated result' % (key + 1))
            require(outcomes[id(burst)] == (det.EVT_CAR_DISABLED, None, None)
                    and sorted((port, code, number) for (port, vno, code), number in events.items() if vno == burst.vno)
                    == [(0, det.EVT_WINDOW, 1), (1, det.EVT_CAR_DISABLED, 1)],
                    'window of VNO %d dropped once, as carrier disabled' % burst.vno)
            require(not any(c[1] == burst.vno for c in contexts), 'no burst context for VNO %d' % burst.vno)

            # the window would have detected, and the next epoch's span starts before its E(c)
            acq = det.acquire(stores[key].ri, stores[key].rq, p0, lane.l0, lane.win,
                              gen.uw_table('uw_table')[lane.uwsel], 0x3000)
            following = lanes[key + 1]
            s0, _ = det.span(window_start(following, following.bursts[0])[1], following.l0, following.win)
            require(acq.detect and s0 < acq.n_det + 2 * lane.l0, 'next span before the end of the cut detection')
        require(outcomes[id(last.bursts[0])][:2] == (det.EVT_DETECT, det.END_DONE), 'burst after the last enable done')
    elif seed_name == 'disable_at_marker':
        first, second = lanes[:2]
        stale, kept = first.bursts[0], second.bursts[0]
        marked = int(stores[0].clock[first.markers[1]])
        require(window_clock[id(stale)] < marked, 'window queued before its marker')
        require(disabled_at[0] == marked + 1 and enabled_at[1] == marked + 2,
                'carrier low for the clock after the marker')
        require(window_start(first, stale)[1] == window_start(second, kept)[1], 'both windows at the same position')
        require(outcomes[id(stale)] == (det.EVT_CAR_DISABLED, None, None)
                and sorted((port, code) for port, vno, code in events if vno == stale.vno)
                == [(0, det.EVT_WINDOW), (1, det.EVT_CAR_DISABLED)], 'first window dropped once, as carrier disabled')
        require(outcomes[id(kept)][:2] == (det.EVT_DETECT, det.END_DONE), 'burst of the second epoch done')
    elif seed_name == 'window_after_disable':
        first, second = lanes
        ends, starts = [], []
        for key, lane in enumerate(lanes):
            burst = lane.bursts[0]
            require(outcomes[id(burst)][:2] == (det.EVT_DETECT, det.END_DONE), 'burst of epoch %d done' % (key + 1))
            track = det.Track(stores[key].ri, stores[key].rq, outcomes[id(burst)][2].pos0, lane.l0, lane.loop)
            starts.append(track.sample_span()[0] // 4)
            for _ in range(lane.l0 + HDR_SYMBOLS + det.payload_symbols(burst.mc)):
                track.next()
            ends.append(track.sample_span()[0] // 4)
        require(ends[0] == starts[1], 'second burst starts at the word where the first left the window')
        require(enabled_at[1] - disabled_at[0] >= 300, 'disabled for 300 clocks')
    elif seed_name == 'l0_rewrite_past_pre':
        *cut, last = lanes
        for key, lane in enumerate(cut):
            burst = lane.bursts[0]
            following = lanes[key + 1]
            acq = outcomes[id(burst)][2]
            header = stores[key].word_written(acq.n_det + 2 * (lane.l0 + HDR_SYMBOLS) - 1)
            require((following.l0, following.uwsel) != (lane.l0, lane.uwsel) and lane.rewrite,
                    'L0 and UWSEL of epoch %d rewritten while disabled' % (key + 2))
            require(enabled_at[key + 1] - disabled_at[key] <= 60, 'disabled for at most 60 clocks')
            require(150 <= disabled_at[key] - header <= 550,
                    'disable 150 to 550 clocks after the last header sample of burst %d' % burst.vno)
            require(outcomes[id(burst)][:2] == (det.EVT_DETECT, det.END_ABORT)
                    and [c[5] for c in contexts if c[1] == burst.vno] == [lane.l0],
                    'burst %d ends with END ABORT at its own L0' % burst.vno)
            require(sorted((port, code, number) for (port, vno, code), number in events.items() if vno == burst.vno)
                    == [(0, det.EVT_WINDOW, 1), (1, det.EVT_DETECT, 1)],
                    'only WINDOW and DETECT for VNO %d' % burst.vno)
        require(outcomes[id(last.bursts[0])][:2] == (det.EVT_DETECT, det.END_DONE)
                and [c[5] for c in contexts if c[1] == last.bursts[0].vno] == [last.l0],
                'burst of the last epoch done at its L0')
    elif seed_name in READ_EDGES:
        lost = seed_name == 'read_overwritten'
        for key, lane in enumerate(lanes):
            store = stores[key]
            index, phase, words, clocks = lane.hold
            burst = lane.bursts[index]
            acq = outcomes[id(burst)][2]
            word = first_word(store.ri, store.rq, acq.pos0, lane, phase)
            before = store.word_written(4 * (word + words - 1))
            after = store.word_written(4 * (word + words))
            require(words == lane.rsize + int(lost) and after - before >= clocks,
                    'carrier %d holds %d words from the oldest word of its %s read' % (lane.car, words, phase))
            require(store.overwritten_at(4 * word, lane.rsize) == (before if lost else after),
                    'oldest word of the %s read overwritten %s the hold' % (phase, 'before' if lost else 'after'))
            if lost and phase == 'collect':
                require(outcomes[id(burst)][:2] == (det.EVT_DETECT, None)
                        and events.get((1, burst.vno, det.EVT_OVERRUN)) == 1
                        and not any(c[1] == burst.vno for c in contexts), 'burst dropped in Collect as an overrun')
            elif lost:
                require(outcomes[id(burst)][:2] == (det.EVT_DETECT, det.END_ABORT), 'payload ends with END ABORT')
            else:
                require(outcomes[id(burst)][:2] == (det.EVT_DETECT, det.END_DONE), '%s read kept' % phase)
        slot_lane = lanes[0]
        require(outcomes[id(slot_lane.bursts[0])][:2] == (det.EVT_DETECT, det.END_REJECT), 'first burst rejected')
        require(sum(number for (_, _, code), number in events.items() if code == det.EVT_OVERRUN) == int(lost),
                'no other overrun')
    elif seed_name in LATER_EDGES:
        lost = seed_name == 'later_read_overwritten'
        lane = lanes[0]
        store = stores[0]
        index, phase, words, clocks = lane.hold
        sent, _ = lane.credits
        burst = lane.bursts[index]
        acq = outcomes[id(burst)][2]
        word = first_word(store.ri, store.rq, acq.pos0, lane, phase)
        before = store.word_written(4 * (word + words - 1))
        after = store.word_written(4 * (word + words))
        track = det.Track(store.ri, store.rq, acq.pos0, lane.l0, lane.loop)
        for _ in range(lane.l0 + HDR_SYMBOLS + det.payload_symbols(burst.mc)):
            track.next()
        pairs = word_pairs(track.positions[lane.l0 + HDR_SYMBOLS:])
        pay = sum(1 for car, kind, *_ in symbols if car == lane.car and kind == det.KIND_PAY)
        require(pairs[sent] == pairs[sent - 1] and pairs[sent + 1][1] == word,
                'PAY symbol %d reads no new word and the next one reads word %d' % (sent, word))
        require(store.word_written(4 * word) + MARGIN < before, 'payload at its credit limit long before the hold')
        require(words == lane.rsize + int(lost) and after - before >= clocks,
                'carrier %d holds %d words from the first word read after the credits return' % (lane.car, words))
        require(store.overwritten_at(4 * word, lane.rsize) == (before if lost else after),
                'that word overwritten %s the hold' % ('before' if lost else 'after'))
        require(released[0] - before >= MARGIN and after - released[0] >= MARGIN + TRK_DELAY
                + RESUME_CLOCKS * (det.payload_symbols(burst.mc) - sent), 'credits return inside the hold')
        if lost:
            require(outcomes[id(burst)][:2] == (det.EVT_DETECT, det.END_ABORT) and pay == sent + 1,
                    'END ABORT after the PAY symbol that the window still serves')
        else:
            require(outcomes[id(burst)][:2] == (det.EVT_DETECT, det.END_DONE)
                    and pay == det.payload_symbols(burst.mc), 'payload done')
        require(not any(code == det.EVT_OVERRUN for _, _, code in events), 'no overrun counted by det')
    elif seed_name == 'before_first':
        lane = lanes[0]
        first, second = lane.bursts
        start, p0 = window_start(lane, first)
        s0, _ = det.span(p0, lane.l0, lane.win)
        require(lane.period == CLOCK_HZ / (2 * 0.25e6) and start == 8 and -8 <= s0 < 0,
                'first span starts a few samples before sample 0')
        require(abs(first.at - p0) <= 2 * lane.win, 'first preamble inside the searched hypotheses')
        require(outcomes[id(first)] == (det.EVT_OVERRUN, None, None), 'first window ends as an overrun')
        require(sorted((port, code) for port, vno, code in events if vno == first.vno)
                == [(0, det.EVT_WINDOW), (1, det.EVT_OVERRUN)]
                and events[(1, first.vno, det.EVT_OVERRUN)] == 1, 'only WINDOW and OVERRUN for the first window')
        require(not any(c[1] == first.vno for c in contexts), 'no burst context for the first window')
        require(outcomes[id(second)][:2] == (det.EVT_DETECT, det.END_DONE), 'second window detects and completes')


def write(seed_name, out):
    lanes, lines, stores, window_clock, uw, eta, sftimes, switching = build(seed_name)
    symbols, contexts, responses, events, outcomes = run_model(lanes, stores, window_clock, uw, eta, sftimes,
                                                               switching)
    check_point(seed_name, lanes, stores, window_clock, events, outcomes, contexts, switching, symbols)
    with open(os.path.join(out, 'det_stim.txt'), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    with open(os.path.join(out, 'det_resp.txt'), 'w') as handle:
        for car, passes, mc, grant, hdelay, adelay in responses:
            handle.write('%x %x %05x %x %x %x\n' % (car, passes, mc, grant, hdelay, adelay))
    with open(os.path.join(out, 'det_sym.txt'), 'w') as handle:
        for car, kind, last, i, q, tag in symbols:
            handle.write('%x %x %x %s %s %x\n' % (car, kind, last, fx.hexw(i, 16), fx.hexw(q, 16), tag))
    with open(os.path.join(out, 'det_bst.txt'), 'w') as handle:
        for car, vno, slot, length, mcmask, l0, timing, sfn, stime in contexts:
            handle.write('%x %x %03x %04x %02x %02x %s %x %s\n' % (car, vno, slot, length, mcmask, l0,
                                                                   fx.hexw(timing, 32), sfn, fx.hexw(stime, 48)))
    with open(os.path.join(out, 'det_evt.txt'), 'w') as handle:
        for (port, vno, code), number in sorted(events.items()):
            for _ in range(number):
                handle.write('%x %x %x\n' % (port, vno, code))
    return len(symbols), len(contexts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', default='default')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    symbols, bursts = write(args.seed, args.out)
    print('det vectors %s: %d symbols, %d bursts' % (args.seed, symbols, bursts))


if __name__ == '__main__':
    main()
