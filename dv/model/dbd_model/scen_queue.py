"""Top-level scenarios that crowd det's acquisition engine, lre's estimator queue and trk's symbol store.

acq_overrun_crowd  windows of seven carriers fill det's acquisition engine while a carrier with a small
                   sample buffer region waits behind them, so some of its windows are overwritten before the
                   engine reaches them, and its lone windows are not
lre_queue_eight    eight L0 = 96 preambles at lre at once, the queue that the region rule is sized for, with
                   frequency offsets over the estimator range
store_back_to_back adjacent carriers whose 16APSK N = 6,144 payloads end in the same clock
"""
import numpy as np

from . import channel, gen, records

QPSK_SHORT = (1 << 16) | (1 << 2) | 0                  # QPSK, n1536_r1_2
PSK8_SHORT = (1 << 16) | (2 << 2) | 1                  # 8PSK, n1536_r2_3
APSK16_SHORT = (1 << 16) | (91 << 6) | (3 << 2) | 2    # 16APSK, n1536_r3_4
APSK16_LONG = (1 << 16) | (1 << 14) | (84 << 6) | (8 << 2) | 2   # 16APSK, n6144_r3_4


# LRE QUEUE

QUEUE_RATE = 3e6            # eight carriers at 3 Msym/s, 24 Msym/s in all
QUEUE_L0 = 96
# frequency offsets in fractions of the estimator range 1 / (T (N + 1)), N = L0 / 2, per slot and carrier
QUEUE_OFFSETS = [
    [-0.95, -0.70, -0.45, -0.20, 0.00, 0.25, 0.50, 0.95],
    [0.95, 0.60, 0.30, 0.10, -0.10, -0.35, -0.60, -0.85],
    [0.00, -0.95, 0.80, -0.55, 0.45, -0.25, 0.15, 0.95],
]
QUEUE_SLOT = 980            # symbols; the QPSK N = 1,536 burst at L0 = 96 is 944
QUEUE_MODCODS = {0: QPSK_SHORT, 1: PSK8_SHORT, 2: APSK16_SHORT}


def queue_range_hz(rate, l0):
    return rate / (l0 // 2 + 1)


def _check_queue(sc, outcomes, back):
    """Every burst decodes, the eight headers of each slot end together, and no edge estimate wraps."""
    from .lre import freq_to_float
    lost = [(w.car, w.sfn, w.slot, outcome) for w, outcome in outcomes if outcome != 'record']
    if lost:
        raise ValueError('lre_queue_eight: model loses bursts %s' % lost[:8])
    recs = [rec for recs in back.records.values() for rec in recs]
    if len(recs) != 8 * len(QUEUE_OFFSETS) or not all(rec.crc_ok for rec in recs):
        raise ValueError('lre_queue_eight: %d records, %d failing their CRC' % (
            len(recs), sum(not rec.crc_ok for rec in recs)))
    # each VNO owns one carrier, so its k-th record is that of slot number k
    number = {id(rec): k for vno_recs in back.records.values() for k, rec in enumerate(vno_recs)}
    # headers of one slot number end at the ADC within a few symbols of each other, so all eight queue at lre
    heard = {}
    for _, car, rec, header in back.finished:
        heard.setdefault(number[id(rec)], []).append(header)
    spread = max(max(clocks) - min(clocks) for clocks in heard.values())
    # the estimate of each burst against the offset it was sent with, in fractions of the range
    worst = 0.0
    edge = 0
    for rec in recs:
        sent = QUEUE_OFFSETS[number[id(rec)]][rec.carrier]
        got = freq_to_float(rec.freq) * (QUEUE_L0 // 2 + 1)
        worst = max(worst, abs(got - sent))
        edge += abs(sent) >= 0.95
    print('lre_queue_eight model: %d records, headers of one slot within %d clocks, %d at 0.95 of the range, '
          'worst estimate error %.3f of the range' % (len(recs), spread, edge, worst))
    if spread > 200:
        raise ValueError('lre_queue_eight: headers of one slot end %d clocks apart, so they do not queue together'
                         % spread)
    if worst > 0.05:
        raise ValueError('lre_queue_eight: an estimate is %.3f of the range from its offset, so it wrapped' % worst)


def lre_queue_eight():
    """Eight 3 Msym/s carriers with L0 = 96, three slots each, aligned on every carrier, so each slot puts eight
    preambles at lre at once: det's two credits and lre's two buffers let them through one after another,
    and the last one's estimate comes about 8 x 580 clocks after the headers. The regions follow the rule,
    whose share covers that wait. The offsets spread over the estimator range, +0.95 and -0.95 of it among
    them, and the three slots carry QPSK, 8PSK and 16APSK in turn. Every burst gives a record."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('lre_queue_eight/impairments')
    level = 2500.0
    carriers = [gen.Carrier(index=c, rate=QUEUE_RATE, centre=-28e6 + 8e6 * c, rolloff=c % 3, uwsel=c & 3,
                            l0=QUEUE_L0, win=16, loop=0xA5, amplitude=level) for c in range(8)]
    vnos = [Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_stride=3, plan_base=8 * v, plan_cap=4)
            for v in range(8)]
    span = queue_range_hz(QUEUE_RATE, QUEUE_L0)
    slots, sends = [], []
    for k, offsets in enumerate(QUEUE_OFFSETS):
        for c in range(8):
            # slot index 8 k + c in the superframe, so the check can tell the slot number from the record
            slots.append(gen.Slot(c, c, 16 + QUEUE_SLOT * k, QUEUE_SLOT - 16, 0x07))
            sends.append(Transmit(modcod_index=(k + c) % 3, impairment=channel.Impairment(
                esno_db=20.0, freq_hz=offsets[c] * span, phase=float(rng.uniform(0, 6.28)),
                timing=float(rng.uniform(-0.3, 0.3)))))
    # each VNO's bank in due order; a VNO owns one carrier, so its entries are already in start order
    order = sorted(range(len(slots)), key=lambda i: (slots[i].vno, slots[i].start))
    slots = [slots[i] for i in order]
    sends = [sends[i] for i in order]
    phase = Phase(superframe_symbols=QUEUE_SLOT * len(QUEUE_OFFSETS) + 40, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, level, QUEUE_RATE)
    return Scenario('lre_queue_eight', carriers, vnos, QUEUE_MODCODS, [1, 2, 3], [phase], noise_sigma=sigma,
                    check=_check_queue)


# ACQUISITION OVERRUN

CROWD_RATE = 2e6            # carriers 0 to 6
SMALL_RATE = 16e6           # carrier 7, with the small region
CROWD_HALFWIDTH = 31        # the largest W, so each window holds the engine for about 2 L0 + 4 W + 19 clocks or more
SMALL_REGION = 240          # words, 160 above the span of one window (80 words), far below the rule's share
CROWD_EVENTS = 3
CROWD_SPACING = 800         # crowd carrier symbols between crowds
CROWD_FIRST = 40
CROWD_SLOT = 680
PACER_LEAD = 956            # carrier 7 symbols from 8 x the crowd start to its pacer window
CROWD_TUNE = (0, 0, 0)      # per crowd, pacer symbols added to land carrier 0's span just inside the pacer's engine time
WAITER_DELAYS = (40, 70, 85)    # per crowd, carrier 7 symbols from the pacer to the windows that wait behind it
SPLIT_CROWD = 2             # in this crowd carrier 3 sends nothing and has a second window, served between the waiters
LONE_DELAY = 2400           # carrier 7 symbols from the pacer to its lone burst, clear of the crowd's estimates


def _check_crowd(sc, outcomes, back):
    """The waiting windows overrun, and every burst of the crowd carriers and every lone burst decodes."""
    by_outcome = {}
    for w, outcome in outcomes:
        by_outcome.setdefault((w.car == 7, outcome), []).append(w)
    overrun = len(by_outcome.get((True, 'overrun'), []))
    others = [(w.car, w.slot, o) for (small, o), ws in by_outcome.items() for w in ws if not small and o != 'record']
    lone = len([w for w in by_outcome.get((True, 'record'), [])])
    print('acq_overrun_crowd model: %d windows of carrier 7 overrun in acquisition, %d of its bursts and %d of the '
          'crowd carriers decode, other outcomes %s' % (
              overrun, lone, len(by_outcome.get((False, 'record'), [])),
              sorted((small, o, len(ws)) for (small, o), ws in by_outcome.items() if o not in ('record', 'overrun'))))
    for c, key, ready, start, end, lost, ran_over, _ in sc.engine_log:
        print('  engine car %d ready %d..%d start %d..%d end %d..%d oldest word lost %d..%d%s' % (
            c, ready[0], ready[1], start[0], start[1], end[0], end[1], lost[0], lost[1], ' OVERRUN' if ran_over else ''))
    if sorted(others) != [(3, w.slot, 'no_detect') for w, o in outcomes if w.car == 3 and o == 'no_detect']:
        raise ValueError('acq_overrun_crowd: crowd carrier windows without a record %s' % others)
    if len(others) != 2:
        raise ValueError('acq_overrun_crowd: %d empty crowd windows, not the 2 of the split crowd' % len(others))
    failed = sum(not rec.crc_ok for recs in back.records.values() for rec in recs)
    if failed:
        raise ValueError('acq_overrun_crowd: %d records fail their CRC' % failed)
    # every window opened ends once, as a record or one drop (counters 2 to 10), in the counts the bench compares
    for v in sc.vnos:
        opened = back.stats.get((v.index, records.EVT_WINDOW), 0)
        ended = sum(back.stats.get((v.index, k), 0) for k in list(records.EVT_DROP.values()) + [records.EVT_RECORD])
        if opened != ended:
            raise ValueError('acq_overrun_crowd: VNO %d opens %d windows and ends %d' % (v.index, opened, ended))
    if overrun != 2 * CROWD_EVENTS or lone != CROWD_EVENTS:
        raise ValueError('acq_overrun_crowd: %d overruns and %d lone records on carrier 7, expected %d and %d' % (
            overrun, lone, 2 * CROWD_EVENTS, CROWD_EVENTS))


def acq_overrun_crowd():
    """Carrier 7 runs at 16 Msym/s with W = 31 and a region of 240 words, 160 above the span of its windows, so
    its oldest span word is overwritten about 1,600 clocks after the span is written. Three times in the
    superframe, seven 2 Msym/s carriers with W = 31 put one L0 = 96 burst each into det's acquisition engine
    at once. Each time carrier 7 has three windows queued: an empty pacer window, whose span is written first,
    so the engine takes it alone, and the crowd's spans are written while it runs, so the round robin then
    serves carriers 0 to 6 before carrier 7 again. Behind the pacer wait a window with a burst (VNO 7) and an
    empty window of VNO 6 over the same span, which the engine reaches only after some 2,000 clocks, so both
    overrun. Between the crowds carrier 7 sends a lone burst, which the engine takes at once and which decodes.
    The crowd carriers' bursts all decode. The model predicts the engine's picks from its clock bounds
    (engine_overruns), and fails when a pick or an overrun is not sure."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('acq_overrun_crowd/impairments')
    level = 3000.0
    carriers = [gen.Carrier(index=c, rate=CROWD_RATE, centre=-29e6 + 5.5e6 * c, rolloff=c % 3, uwsel=c & 3, l0=96,
                            win=16, loop=0xA5, amplitude=level, halfwidth=CROWD_HALFWIDTH) for c in range(7)]
    carriers.append(gen.Carrier(index=7, rate=SMALL_RATE, centre=21e6, rolloff=1, uwsel=3, l0=96, win=16, loop=0xA5,
                                amplitude=level, halfwidth=CROWD_HALFWIDTH))
    vnos = [Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_stride=3, plan_base=32 * v, plan_cap=16)
            for v in range(8)]
    modcods = {1: PSK8_SHORT, 2: APSK16_SHORT}

    def impairment():
        return channel.Impairment(esno_db=20.0, freq_hz=float(rng.uniform(-3000, 3000)),
                                  phase=float(rng.uniform(0, 6.28)), timing=float(rng.uniform(-0.3, 0.3)))

    slots, sends = [], []
    for e in range(CROWD_EVENTS):
        crowd = CROWD_FIRST + CROWD_SPACING * e
        for c in range(7):
            split = e == SPLIT_CROWD and c == 3
            slots.append(gen.Slot(c, c, crowd, CROWD_SLOT, 0x06))
            sends.append(Transmit(present=not split, modcod_index=1 + c % 2, impairment=impairment()))
            if split:
                # ready with the crowd but queued behind the first, so the engine takes it just after the first
                # waiter of carrier 7 has overrun, and it must end as 'no detect'
                slots.append(gen.Slot(c, c, crowd, CROWD_SLOT, 0x06))
                sends.append(Transmit(present=False))
        pacer = 8 * crowd + PACER_LEAD + CROWD_TUNE[e]
        slots.append(gen.Slot(7, 7, pacer, 200, 0x06))
        sends.append(Transmit(present=False))
        slots.append(gen.Slot(7, 7, pacer + WAITER_DELAYS[e], 700, 0x02))
        sends.append(Transmit(modcod_index=1, impairment=impairment()))
        slots.append(gen.Slot(7, 6, pacer + WAITER_DELAYS[e], 700, 0x02))
        sends.append(Transmit(present=False))
        slots.append(gen.Slot(7, 7, pacer + LONE_DELAY, 700, 0x02))
        sends.append(Transmit(modcod_index=1, impairment=impairment()))
    # each VNO's bank in due order, because btp holds a head entry until it is due
    rate = {c.index: c.rate for c in carriers}
    order = sorted(range(len(slots)), key=lambda i: (slots[i].vno, slots[i].start / rate[slots[i].carrier]))
    slots = [slots[i] for i in order]
    sends = [sends[i] for i in order]
    superframe = CROWD_FIRST + CROWD_SPACING * CROWD_EVENTS + 100
    phase = Phase(superframe_symbols=superframe, plans=[slots], sends=[sends])
    # carrier 7 at 14 dB, so the 2 Msym/s carriers see more than 128 LSB of noise after mf and noise-only
    # windows stay below the threshold (det note)
    sigma = channel.sigma_for(14.0, level, SMALL_RATE)
    return Scenario('acq_overrun_crowd', carriers, vnos, modcods, [2, 3], [phase], noise_sigma=sigma,
                    region_words={7: SMALL_REGION}, engine_schedule=True, check=_check_crowd)


# TRK STORE

STORE_RATE = 3e6
STORE_L0 = 64
STORE_SLOT = 1760           # symbols; the 16APSK N = 6,144 burst at L0 = 64 is 1,728
STORE_STAGGER = 16          # symbols between the pairs of the second slot


def _check_store(sc, outcomes, back):
    lost = [(w.car, w.slot, outcome) for w, outcome in outcomes if outcome != 'record']
    recs = [rec for recs in back.records.values() for rec in recs]
    failed = sum(not rec.crc_ok for rec in recs)
    long_apsk = sum(rec.long and rec.mod == 2 for rec in recs)
    # the demap ends (last payload symbol at the ADC) of each slot number: the same clock within a pair
    ends = {}
    for finish, car, rec, _ in back.finished:
        ends.setdefault((rec.seq, car // 2), []).append(finish)
    spread = max(max(clocks) - min(clocks) for clocks in ends.values())
    print('store_back_to_back model: %d records, %d of them 16APSK N = 6,144, %d failing their CRC, last payload '
          'symbols of a pair at most %d clocks apart at the ADC' % (len(recs), long_apsk, failed, spread))
    if spread > 8:
        raise ValueError('store_back_to_back: the payloads of a pair end %d clocks apart' % spread)
    if lost or failed or long_apsk != len(recs) or len(recs) != 16:
        raise ValueError('store_back_to_back: lost %s, %d CRC failures, %d long 16APSK of %d records' % (
            lost[:8], failed, long_apsk, len(recs)))


def store_back_to_back():
    """Eight 3 Msym/s carriers with 16APSK N = 6,144 bursts of the same length and no timing offset, so the
    payloads of adjacent carriers, whose trk store regions are adjacent, end in the same clock at the ADC: all
    eight in the first slot, and pairs 2k and 2k + 1 in the second, the pairs 16 symbols apart. Every record is
    compared bit-exact."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('store_back_to_back/impairments')
    level = 2500.0
    carriers = [gen.Carrier(index=c, rate=STORE_RATE, centre=-28e6 + 8e6 * c, rolloff=1, uwsel=c & 3, l0=STORE_L0,
                            win=16, loop=0xA5, amplitude=level) for c in range(8)]
    vnos = [Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_stride=11, plan_base=8 * v, plan_cap=4)
            for v in range(8)]
    slots, sends = [], []
    for k in range(2):
        for c in range(8):
            start = 16 + k * (STORE_SLOT + 4 * STORE_STAGGER) + (k * (c // 2) * STORE_STAGGER)
            slots.append(gen.Slot(c, c, start, STORE_SLOT, 0x01))
            # no timing offset, so that the pairs' symbols fall in the same clocks
            sends.append(Transmit(modcod_index=0, impairment=channel.Impairment(
                esno_db=20.0, freq_hz=float(rng.uniform(-3000, 3000)), phase=float(rng.uniform(0, 6.28)),
                timing=0.0)))
    order = sorted(range(len(slots)), key=lambda i: (slots[i].vno, slots[i].start))
    slots = [slots[i] for i in order]
    sends = [sends[i] for i in order]
    phase = Phase(superframe_symbols=2 * (STORE_SLOT + 4 * STORE_STAGGER) + 200, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, level, STORE_RATE)
    return Scenario('store_back_to_back', carriers, vnos, {0: APSK16_LONG}, [8], [phase], noise_sigma=sigma,
                    check=_check_store)


SCENARIOS = {
    'lre_queue_eight': lre_queue_eight,
    'acq_overrun_crowd': acq_overrun_crowd,
    'store_back_to_back': store_back_to_back,
}
