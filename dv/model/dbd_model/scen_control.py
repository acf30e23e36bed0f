from . import channel, gen, records


def _base():
    # imported late, because scenario.py imports this module for its table
    from . import scenario
    return scenario


def _second_carrier(first):
    return gen.Carrier(index=1, rate=1e6, centre=-4.1e6, rolloff=1, uwsel=2, l0=64, win=16, loop=0xA5,
                       amplitude=first.amplitude)


def vno_disable_traffic():
    """VNO 1 is disabled with two records held by stalled responses, one codeword queued behind its full
    ring and one burst in its payload. Once DRAINED, software moves the ring and enables the VNO again."""
    base = _base()
    rng = gen.rng_for('vno_disable_traffic/impairments')
    first = base._qpsk_carrier()
    second = _second_carrier(first)
    vnos = [base.Vno(1, ring_base=0x10000000, ring_log2=1, ring_stride=3, plan_base=0, plan_cap=8),
            base.Vno(2, ring_base=0x10100000, ring_stride=3, plan_base=16, plan_cap=8)]
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    starts = (16, 940, 1864, 2788)
    before = [gen.Slot(0, 1, s, 920, 0x08) for s in starts] + [gen.Slot(1, 2, s + 8, 920, 0x08) for s in starts]
    after = [gen.Slot(0, 1, s, 920, 0x08) for s in starts[:2]] + [gen.Slot(1, 2, s + 8, 920, 0x08) for s in starts[:2]]
    plans = [before, after]
    sends = [[base.Transmit(impairment=base._impairment(rng)) for _ in plan] for plan in plans]
    phase = base.Phase(superframe_symbols=4000, plans=plans, sends=sends, swap_each=True)
    sigma = channel.sigma_for(20.0, first.amplitude, first.rate)
    moved = 0x10200000
    return base.Scenario(
        'vno_disable_traffic', [first, second], vnos, modcods, [1], [phase], noise_sigma=sigma,
        # responses of VNO 1 held from before its first record until after the disable
        stalls=[(0, 900, 1, 2400 * 80)],
        late_writes=[(0, 3000, base.vno_reg(1, base.VNO_CTRL), 0),
                     (0, 3850, base.vno_reg(1, base.RING_BASE), moved),
                     (0, 3860, base.vno_reg(1, base.RING_CONS), 2),
                     (0, 3900, base.vno_reg(1, base.VNO_CTRL), 1)],
        late_reads=[(0, 3100, base.vno_reg(1, base.VNO_STATUS), 0x300),
                    (0, 3100, base.vno_reg(1, base.VNO_PAGES), 0x7F),
                    (0, 3800, base.vno_reg(1, base.VNO_STATUS), 0x300),
                    (0, 3800, base.vno_reg(1, base.VNO_PAGES), 0x7F)])


def capped_decode():
    """VNO 1's carrier is 17 dB weaker and its bursts use the rate 5/6 code, so they reach the iteration cap.
    VNO 2's bursts end while the capped decode runs and are dispatched next."""
    base = _base()
    rng = gen.rng_for('capped_decode/impairments')
    strong = base._qpsk_carrier()
    weak = gen.Carrier(index=0, rate=1e6, centre=strong.centre, rolloff=1, uwsel=1, l0=64, win=16, loop=0xA5,
                       amplitude=strong.amplitude * 10 ** (-17.0 / 20))
    strong = _second_carrier(strong)
    vnos = [base.Vno(1, ring_base=0x10000000, ring_stride=3, icap=40, plan_base=0, plan_cap=4),
            base.Vno(2, ring_base=0x10100000, ring_stride=3, plan_base=8, plan_cap=4)]
    modcods = {3: (1 << 16) | (1 << 2) | 0, 4: (1 << 16) | (4 << 2) | 0}
    plan = [gen.Slot(0, 1, 16, 940, 0x10), gen.Slot(1, 2, 28, 940, 0x08),
            gen.Slot(0, 1, 944, 940, 0x10), gen.Slot(1, 2, 956, 940, 0x08)]
    sends = [base.Transmit(modcod_index=4 if slot.vno == 1 else 3, impairment=base._impairment(rng)) for slot in plan]
    phase = base.Phase(superframe_symbols=1880, plans=[plan], sends=[sends])
    sigma = channel.sigma_for(20.0, strong.amplitude, strong.rate)
    return base.Scenario('capped_decode', [weak, strong], vnos, modcods, [1, 4], [phase], noise_sigma=sigma)


def table_rewrite():
    """MODCOD 3 is rewritten from QPSK on code 1 to 8PSK on code 2 while a burst uses it, and code 1 is
    written while that burst holds it and again once it is idle."""
    base = _base()
    rng = gen.rng_for('table_rewrite/impairments')
    car = base._qpsk_carrier()
    vno = base.Vno(1, ring_base=0x10000000, ring_stride=3)
    qpsk = (1 << 16) | (1 << 2) | 0
    psk8 = (1 << 16) | (2 << 2) | 1
    modcods = {3: qpsk}
    plan = [gen.Slot(0, 1, 16, 940, 0x08), gen.Slot(0, 1, 1000, 940, 0x08), gen.Slot(0, 1, 2000, 940, 0x08)]
    sends = [base.Transmit(impairment=base._impairment(rng)),
             base.Transmit(modcod_word=psk8, impairment=base._impairment(rng)),
             base.Transmit(impairment=base._impairment(rng))]
    phase = base.Phase(superframe_symbols=2960, plans=[plan], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    codes = base.codes.load()
    code = codes[1]
    entry = 0x1000 + 4 * code.index
    row = code.base + 5
    rewrite = [(base.region(5, row), code.matrix_words()[5]),
               (base.region(5, entry), code.base),
               (base.region(5, entry + 2), code.edges),
               (base.region(5, entry + 1), len(code.layers) | (code.cols << 8) | (code.kcols << 16))]
    writes = [(0, 400, base.region(4, 3), psk8)]
    writes += [(0, 500 + k, addr, data) for k, (addr, data) in enumerate(rewrite)]
    writes += [(0, 1500 + k, addr, data) for k, (addr, data) in enumerate(rewrite)]
    writes += [(0, 1800, base.region(4, 3), qpsk)]
    return base.Scenario('table_rewrite', [car], [vno], modcods, [1, 2], [phase], noise_sigma=sigma,
                         late_writes=writes)


def window_overlap():
    """VNO 1 plans six overlapping windows on carrier 0, two more than its window queue holds, while VNO 2
    runs a valid plan on carrier 1."""
    base = _base()
    rng = gen.rng_for('window_overlap/impairments')
    first = base._qpsk_carrier()
    second = _second_carrier(first)
    vnos = [base.Vno(1, ring_base=0x10000000, ring_stride=3, plan_base=0, plan_cap=8),
            base.Vno(2, ring_base=0x10100000, ring_stride=3, plan_base=16, plan_cap=8)]
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    overlap = [gen.Slot(0, 1, 16 + 2 * k, 940 - 2 * k, 0x08) for k in range(6)]
    plan = overlap + [gen.Slot(0, 1, 1000, 940, 0x08), gen.Slot(1, 2, 16, 940, 0x08), gen.Slot(1, 2, 1000, 940, 0x08)]
    sends = [base.Transmit(present=k == 0, impairment=base._impairment(rng)) for k in range(len(overlap))]
    sends += [base.Transmit(impairment=base._impairment(rng)) for _ in range(3)]
    phase = base.Phase(superframe_symbols=1960, plans=[plan], sends=[sends])
    sigma = channel.sigma_for(20.0, first.amplitude, first.rate)
    return base.Scenario('window_overlap', [first, second], vnos, modcods, [1], [phase], noise_sigma=sigma)


def code_not_loaded():
    """MODCOD 5 names code 3, which is not loaded, and is a header mismatch on both carriers until software
    loads the code between the first two superframes. Code 2 of MODCOD 6 is cleared (DIR_SHAPE 0) between
    the last two, and its bursts are header mismatches again. VNO_PAGES reads 0 during mismatched bursts."""
    base = _base()
    rng = gen.rng_for('code_not_loaded/impairments')
    first = base._qpsk_carrier()
    second = _second_carrier(first)
    vnos = [base.Vno(1, ring_base=0x10000000, ring_stride=3, plan_base=0, plan_cap=4),
            base.Vno(2, ring_base=0x10100000, ring_stride=3, plan_base=8, plan_cap=4)]
    modcods = {3: (1 << 16) | (1 << 2) | 0,
               5: (1 << 16) | (3 << 2) | 0,
               6: (1 << 16) | (2 << 2) | 1}
    plan = [gen.Slot(0, 1, 16, 940, 0x68), gen.Slot(1, 2, 28, 940, 0x68),
            gen.Slot(0, 1, 1000, 940, 0x68), gen.Slot(1, 2, 1012, 940, 0x68)]
    entries = [[5, 6, 3, 5],
               [5, 6, 3, 5],
               [6, 6, 5, 3]]
    sends = [[base.Transmit(modcod_index=entry, impairment=base._impairment(rng)) for entry in row] for row in entries]
    superframe = 2400
    phase = base.Phase(superframe_symbols=superframe, plans=[plan] * len(entries), sends=sends)
    sigma = channel.sigma_for(20.0, first.amplitude, first.rate)

    # code 3 loaded after the last header of the first superframe, DIR_SHAPE last
    code = base.codes.load()[3]
    entry = 0x1000 + 4 * code.index
    load = [(base.region(5, code.base + offset), word) for offset, word in enumerate(code.matrix_words())]
    load += [(base.region(5, entry), code.base),
             (base.region(5, entry + 2), code.edges),
             (base.region(5, entry + 1), len(code.layers) | (code.cols << 8) | (code.kcols << 16))]
    writes = [(0, 1300 + k, addr, data) for k, (addr, data) in enumerate(load)]

    # code 2 cleared once the second superframe's codeword on it is released
    writes.append((0, superframe + 1400, base.region(5, 0x1000 + 4 * 2 + 1), 0))

    pages = base.VNO_PAGES
    reads = [(0, 500, base.vno_reg(1, pages), 0x7F), (0, 1500, base.vno_reg(2, pages), 0x7F),
             (0, 2 * superframe + 500, base.vno_reg(1, pages), 0x7F),
             (0, 2 * superframe + 500, base.vno_reg(2, pages), 0x7F)]
    return base.Scenario('code_not_loaded', [first, second], vnos, modcods, [1, 2], [phase], noise_sigma=sigma,
                         late_writes=writes, late_reads=reads)


# CARRIER DISABLED AND ENABLED AGAIN IN TRAFFIC

REENABLE_SUPERFRAME = 2000      # symbols, 160,000 clocks
REENABLE_STARTS = (16, 1000)    # carrier 0 slots of VNO 1, each superframe
# Each enable has its first access clock A at P + j of a strobe. After the strobe (j = 3) the strobe marks nothing
# on the carrier and its superframe's windows find their marker missed, and before it (j = -3) the strobe marks
# sample 2 of the new epoch.
REENABLE_POINTS = ((2, 3), (4, -3))
# A = P - 1 makes the strobe's line sample 0 of the new epoch. With A = P the ddc starts a line after the strobe
# and det sees the pulse in the first clock of the enable, so the entry is missed as with A = P + 1.
AT_STROBE_POINTS = ((1, -1), (3, 0), (5, 1))
AT_STROBE_DISABLE = 1975        # symbols into the superframe, after the second burst and before the next strobe


def _reenable_expected():
    """VNO 1 outcomes by superframe, slot 16 then slot 1000. 'refused' is a 'carrier disabled' drop of a window
    that det does not open."""
    return [('record', 'record'),
            ('record', 'carrier_disabled'),            # queued while its span is written, dropped at the disable
            ('carrier_disabled', 'carrier_disabled'),  # marker missed, the enable came after the strobe
            ('record', 'refused'),                     # reaches det while the carrier is disabled
            ('record', 'record')]                      # strobe taken after the enable


def _at_strobe_expected():
    return [('record', 'record'),                      # disabled after the second burst
            ('record', 'record'),                      # A = P - 1, the strobe marks sample 0
            ('record', 'record'),                      # disabled after the second burst
            ('carrier_disabled', 'carrier_disabled'),  # A = P, marker missed
            ('record', 'record'),                      # disabled after the second burst
            ('carrier_disabled', 'carrier_disabled'),  # A = P + 1, marker missed
            ('record', 'record')]


def _enable_traffic(name, expected, disables, points):
    """Carrier 0 (VNO 1) disabled at the given symbols from the first strobe and enabled again by writes aimed at
    the strobes of points, while carrier 1 (VNO 2) carries two bursts in every superframe. The counters of VNO 1
    are read before every strobe."""
    base = _base()
    rng = gen.rng_for(name + '/impairments')
    first = base._qpsk_carrier()
    second = _second_carrier(first)
    vnos = [base.Vno(1, ring_base=0x10000000, ring_stride=3, plan_base=0, plan_cap=4),
            base.Vno(2, ring_base=0x10100000, ring_stride=3, plan_base=8, plan_cap=4)]
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    plan = [gen.Slot(0, 1, start, 940, 0x08) for start in REENABLE_STARTS]
    plan += [gen.Slot(1, 2, start + 12, 940, 0x08) for start in REENABLE_STARTS]
    sends = [[base.Transmit(impairment=base._impairment(rng)) for _ in plan] for _ in expected]
    phase = base.Phase(superframe_symbols=REENABLE_SUPERFRAME, plans=[plan] * len(expected), sends=sends)
    sigma = channel.sigma_for(20.0, first.amplitude, first.rate)
    off = base.car_ctrl(first, 0)
    writes = [(0, after, base.car_reg(0, base.CAR_CTRL), off) for after in disables]
    enables = [(0, n, 0, j) for n, j in points]

    # VNO 1 counts so far, read before the next superframe's windows
    drops, windows = 0, 0
    reads = []
    for number, pair in enumerate(expected):
        drops += sum(outcome in ('carrier_disabled', 'refused') for outcome in pair)
        windows += sum(outcome != 'refused' for outcome in pair)
        reads.append((0, (number + 1) * REENABLE_SUPERFRAME - 20, [
            'R %05x %08x ffffffff' % (base.stat_reg(1, records.EVT_DROP['carrier_disabled']), drops),
            'R %05x %08x ffffffff' % (base.stat_reg(1, records.EVT_DROP['plan_conflict']), 0),
            'R %05x %08x ffffffff' % (base.stat_reg(1, records.EVT_WINDOW), windows)]))

    def check(sc, outcomes, back):
        seen = {}
        for window, outcome in sorted(outcomes, key=lambda item: (item[0].strobe_clock, item[0].start)):
            seen.setdefault(window.vno, []).append(outcome)
        wanted = ['carrier_disabled' if outcome == 'refused' else outcome for pair in expected for outcome in pair]
        if seen.get(1) != wanted:
            raise ValueError('%s: VNO 1 outcomes %s, the scenario assumes %s' % (name, seen.get(1), wanted))
        if seen.get(2) != ['record'] * 2 * len(expected):
            raise ValueError('%s: VNO 2 outcomes %s' % (name, seen.get(2)))
        if back.stats.get((1, records.EVT_WINDOW), 0) != windows:
            raise ValueError('%s: VNO 1 opens %d windows, the reads assume %d' % (
                name, back.stats.get((1, records.EVT_WINDOW), 0), windows))
        if back.stats.get((1, records.EVT_DROP['plan_conflict']), 0):
            raise ValueError('%s: VNO 1 has plan conflicts' % name)

    return base.Scenario(name, [first, second], vnos, modcods, [1], [phase], noise_sigma=sigma,
                         late_writes=writes, strobe_enables=enables, late_ops=reads, check=check)


def carrier_reenable_traffic():
    """The first disable falls while the window of the second slot of superframe 1 waits for its span, so that
    window is dropped as 'carrier disabled'. The enable three clocks after strobe 2 leaves both windows of
    superframe 2 without a marker, and they are dropped at the head of the queue. Superframe 3 decodes its first
    burst on the new epoch, and the second disable comes before the window of its second slot, which det refuses.
    The enable three clocks before strobe 4 lets that strobe mark the new epoch, so both bursts of superframe 4
    are records."""
    # disables in superframe 1 halfway through the 5,400 clocks in which the second window waits for its span,
    # and in superframe 3 between the end of the first burst and the second window
    disables = (REENABLE_SUPERFRAME + 1044, 3 * REENABLE_SUPERFRAME + 990)
    return _enable_traffic('carrier_reenable_traffic', _reenable_expected(), disables, REENABLE_POINTS)


def carrier_enable_at_strobe():
    """Carrier 0 is disabled after the second burst of superframes 0, 2 and 4 and enabled again with the first
    access clock one clock before, in and one clock after the next strobe. Only the enable before the strobe
    gets a marker for its superframe, and both bursts of every superframe after an enable are records."""
    disables = tuple(number * REENABLE_SUPERFRAME + AT_STROBE_DISABLE for number in (0, 2, 4))
    return _enable_traffic('carrier_enable_at_strobe', _at_strobe_expected(), disables, AT_STROBE_POINTS)


SCENARIOS = {
    'carrier_reenable_traffic': carrier_reenable_traffic,
    'carrier_enable_at_strobe': carrier_enable_at_strobe,
    'vno_disable_traffic': vno_disable_traffic,
    'capped_decode': capped_decode,
    'table_rewrite': table_rewrite,
    'code_not_loaded': code_not_loaded,
    'window_overlap': window_overlap,
}
