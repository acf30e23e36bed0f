from . import channel, gen

QPSK_SHORT = (1 << 16) | (1 << 2) | 0            # QPSK, n1536_r1_2
QPSK_LONG = (1 << 16) | (1 << 14) | (6 << 2) | 0  # QPSK, n6144_r1_2
PSK8_SHORT = (1 << 16) | (2 << 2) | 1            # 8PSK, n1536_r2_3
APSK16_SHORT = (1 << 16) | (91 << 6) | (3 << 2) | 2


def _impairment(rng, esno=20.0):
    return channel.Impairment(esno_db=esno, freq_hz=float(rng.uniform(-3000, 3000)), phase=float(rng.uniform(0, 6.28)),
                              timing=float(rng.uniform(-0.3, 0.3)))


def overrun_after_admission():
    """Carrier 2 runs at 16 Msym/s with a region far below the rule. Its header completes just after two
    L0 = 96 preambles of carriers 0 and 1, so it waits behind both estimates, and its first payload word is
    overwritten before admission. Carrier 3's burst is admitted next and decodes."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('overrun_after_admission/impairments')
    level = 4000.0
    carriers = [
        gen.Carrier(index=0, rate=1e6, centre=5.3125e6, rolloff=1, uwsel=1, l0=96, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=1, rate=1e6, centre=8.5e6, rolloff=1, uwsel=2, l0=96, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=2, rate=16e6, centre=-20e6, rolloff=1, uwsel=0, l0=32, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=3, rate=1e6, centre=11.5e6, rolloff=1, uwsel=3, l0=64, win=16, loop=0xA5, amplitude=level),
    ]
    vnos = [Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_stride=3, plan_base=8 * v, plan_cap=4) for v in range(4)]
    modcods = {3: QPSK_SHORT}
    slots = [gen.Slot(0, 0, 100, 960, 0x08), gen.Slot(1, 1, 101, 960, 0x08),
             gen.Slot(2, 2, 3824, 900, 0x08), gen.Slot(3, 3, 144, 940, 0x08)]
    sends = [Transmit(impairment=_impairment(rng)) for _ in slots]
    phase = Phase(superframe_symbols=1100, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, level, 16e6)
    return Scenario('overrun_after_admission', carriers, vnos, modcods, [1], [phase], noise_sigma=sigma,
                    region_words={2: 78})


def long_codes_eight():
    """Eight 3 Msym/s carriers with aligned N = 6144 slots, two per carrier. The responses of every VNO are
    held back while the second slots are admitted, so the first codewords keep their pages meanwhile."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('long_codes_eight/impairments')
    level = 2500.0
    carriers = [gen.Carrier(index=c, rate=3e6, centre=-28e6 + 8e6 * c, rolloff=1, uwsel=c & 3, l0=64, win=16,
                            loop=0xA5, amplitude=level) for c in range(8)]
    vnos = [Vno(v, quota=8, ring_base=0x10000000 + 0x100000 * v, ring_stride=7, plan_base=8 * v, plan_cap=4)
            for v in range(8)]
    modcods = {6: QPSK_LONG}
    slots = [gen.Slot(c, c, 20 + 3400 * k, 3380, 0x40) for k in range(2) for c in range(8)]
    sends = [Transmit(modcod_index=6, impairment=_impairment(rng)) for _ in slots]
    phase = Phase(superframe_symbols=6900, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, level, 3e6)
    first_end = 20 + 3380
    stalls = [(0, first_end - 200, v, 16000) for v in range(8)]
    return Scenario('long_codes_eight', carriers, vnos, modcods, [6], [phase], noise_sigma=sigma, stalls=stalls)


def slow_full_load():
    """Seven carriers summing to 24 Msym/s, the 0.25 Msym/s carrier 5 with L0 = 96, regions by the rule."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('slow_full_load/impairments')
    level = 3500.0
    carriers = [
        gen.Carrier(index=0, rate=16e6, centre=-20e6, rolloff=1, uwsel=0, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=1, rate=3e6, centre=5e6, rolloff=2, uwsel=3, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=2, rate=3e6, centre=10e6, rolloff=2, uwsel=1, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=3, rate=1e6, centre=-5.5e6, rolloff=1, uwsel=1, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=4, rate=0.5e6, centre=-2.5e6, rolloff=1, uwsel=2, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=5, rate=0.25e6, centre=25e6, rolloff=0, uwsel=2, l0=96, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=6, rate=0.25e6, centre=20e6, rolloff=0, uwsel=0, l0=32, win=16, loop=0xA5, amplitude=level),
    ]
    vnos = [Vno(0, ring_base=0x10000000, ring_log2=5, ring_stride=4, plan_base=0, plan_cap=16),
            Vno(2, ring_base=0x10100000, ring_stride=4, plan_base=32, plan_cap=8),
            Vno(5, ring_base=0x10200000, ring_stride=4, plan_base=48, plan_cap=8)]
    modcods = {0: QPSK_SHORT, 1: PSK8_SHORT, 2: APSK16_SHORT}
    slots, sends = [], []

    def add(slot, modcod):
        slots.append(slot)
        sends.append(Transmit(modcod_index=modcod, impairment=_impairment(rng)))

    for k in range(12):
        add(gen.Slot(0, 0, 40 + 960 * k, 940, 0x01), 0)
    # the slow carriers' slots leave their whole search span after the first sample
    add(gen.Slot(5, 2, 24, 540, 0x04), 2)
    add(gen.Slot(6, 5, 24, 480, 0x04), 2)
    for k in range(3):
        add(gen.Slot(1, 2, 30 + 700 * k, 660, 0x02), 1)
        add(gen.Slot(2, 2, 2400 + 700 * k, 660, 0x02), 1)
    add(gen.Slot(3, 5, 20, 940, 0x01), 0)
    add(gen.Slot(4, 5, 12, 940, 0x01), 0)

    # each VNO's bank in due order, because btp holds a head entry until it is due
    rates = {c.index: c.rate for c in carriers}
    order = sorted(range(len(slots)), key=lambda k: slots[k].start / rates[slots[k].carrier])
    slots = [slots[k] for k in order]
    sends = [sends[k] for k in order]
    phase = Phase(superframe_symbols=560, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, level, 16e6)
    return Scenario('slow_full_load', carriers, vnos, modcods, [1, 2, 3], [phase], noise_sigma=sigma)


def plan_order():
    """VNO 1 has slots on a 16 and a 1 Msym/s carrier whose start order is not their time order. Its first
    entry is on carrier 2, disabled while that entry is the scan head, and the VNO's swap at the next strobe
    still takes effect."""
    from .scenario import CAR_CTRL, Phase, Scenario, Transmit, Vno, car_ctrl, car_reg  # scenario imports this module
    rng = gen.rng_for('plan_order/impairments')
    level = 4000.0
    carriers = [
        gen.Carrier(index=0, rate=16e6, centre=-20e6, rolloff=1, uwsel=0, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=1, rate=1e6, centre=5.3125e6, rolloff=1, uwsel=1, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=2, rate=1e6, centre=-4.1e6, rolloff=1, uwsel=2, l0=64, win=16, loop=0xA5, amplitude=level),
    ]
    vnos = [Vno(1, ring_base=0x10000000, ring_stride=3, plan_base=0, plan_cap=4)]
    modcods = {3: QPSK_SHORT}
    # due order: carrier 2 at symbol 40, carrier 0 at 10,000 clocks, carrier 1 at 12,000 clocks
    first = [gen.Slot(2, 1, 40, 940, 0x08), gen.Slot(0, 1, 2000, 940, 0x08), gen.Slot(1, 1, 150, 940, 0x08)]
    second = [gen.Slot(1, 1, 0, 940, 0x08), gen.Slot(0, 1, 2000, 940, 0x08)]
    sends = [[Transmit(present=False), Transmit(impairment=_impairment(rng)), Transmit(impairment=_impairment(rng))],
             [Transmit(impairment=_impairment(rng)), Transmit(impairment=_impairment(rng))]]
    phase = Phase(superframe_symbols=1200, plans=[first, second], sends=sends, swap_each=True)
    sigma = channel.sigma_for(20.0, level, 16e6)
    return Scenario('plan_order', carriers, vnos, modcods, [1], [phase], noise_sigma=sigma,
                    late_writes=[(0, 10, car_reg(2, CAR_CTRL), car_ctrl(carriers[2], 0))])


def window_ahead_of_marker():
    """A 1 Msym/s carrier programmed with W = 16, above the filter delay of about 11.5 symbols. Its first slot
    of every superframe starts within W symbols of the boundary, so its due time is negative and btp issues
    the window at the strobe, before the carrier's marker has left mf, and det holds it until the marker."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('window_ahead_of_marker/impairments')
    car = gen.Carrier(index=0, rate=1e6, centre=5.3125e6, rolloff=1, uwsel=1, l0=64, win=16, loop=0xA5,
                      amplitude=12000.0, halfwidth=16)
    vno = Vno(1, ring_base=0x10000000, ring_stride=3, plan_base=0, plan_cap=4)
    plans = [[gen.Slot(0, 1, start, 940, 0x08), gen.Slot(0, 1, 950, 940, 0x08)] for start in (0, 3, 1)]
    sends = [[Transmit(impairment=_impairment(rng)) for _ in plan] for plan in plans]
    phase = Phase(superframe_symbols=1900, plans=plans, sends=sends, swap_each=True)
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    return Scenario('window_ahead_of_marker', [car], [vno], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma)


FULL_PLAN_SLOTS = 128           # per VNO, 8 VNOs fill the 1,024 active entries of the plan RAM
FULL_PLAN_SPACING = 124         # symbols between empty slots, so no window arrives within 2,000 clocks of another leaving


def _check_full_plan(sc, outcomes, back):
    slots = len(sc.phases[0].plans[0])
    records = [outcome for _, outcome in outcomes if outcome == 'record']
    print('full_plan model: %d slots in one superframe, %d windows issued, %d records, %d drops' % (
        slots, len(outcomes), len(records), len(outcomes) - len(records)))
    if slots != 1024 or len(outcomes) != 1024:
        raise ValueError('full_plan: %d slots and %d windows, not 1,024' % (slots, len(outcomes)))
    if len(records) != len(sc.vnos):
        raise ValueError('full_plan: %d records, one per VNO expected' % len(records))


def full_plan():
    """Every VNO fills its bank of 128 entries, so one superframe issues 1,024 windows. Each VNO owns one
    3 Msym/s carrier and sends one burst, at a different position of its list. The other windows find no
    burst."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('full_plan/impairments')
    level = 2500.0
    carriers = [gen.Carrier(index=c, rate=3e6, centre=-28e6 + 8e6 * c, rolloff=1, uwsel=c & 3, l0=32, win=16,
                            loop=0xA5, amplitude=level) for c in range(8)]
    vnos = [Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_stride=3, plan_base=2 * FULL_PLAN_SLOTS * v,
                plan_cap=FULL_PLAN_SLOTS) for v in range(8)]
    slots, sends = [], []
    for c in range(8):
        start = 16 + 8 * c
        for k in range(FULL_PLAN_SLOTS):
            present = k == 8 + 15 * c
            length = 900 if present else FULL_PLAN_SPACING - 12
            slots.append(gen.Slot(c, c, start, length, 0x08))
            sends.append(Transmit(present=present, impairment=_impairment(rng)))
            start += length + 20 if present else FULL_PLAN_SPACING
    superframe = max(s.start + s.length for s in slots) + 200
    phase = Phase(superframe_symbols=superframe, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, level, 3e6)
    return Scenario('full_plan', carriers, vnos, {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                    check=_check_full_plan)


SCENARIOS = {
    'overrun_after_admission': overrun_after_admission,
    'long_codes_eight': long_codes_eight,
    'slow_full_load': slow_full_load,
    'plan_order': plan_order,
    'full_plan': full_plan,
    'window_ahead_of_marker': window_ahead_of_marker,
}
