import dataclasses

from . import channel, gen, records

REWRITE_RATE = 10e6
REWRITE_SUPERFRAME = 2400           # symbols, 19,200 clocks
REWRITE_FIRST = 200                 # slot of VNO 2, decoded in every superframe
REWRITE_HELD = 1200                 # slot of VNO 1, whose burst meets the rewrite
REWRITE_SLOT = 940
REWRITE_OFFSETS = list(range(150, 551, 20))     # clocks from the header at the matched filter to the first write
REWRITE_DISABLE = 2300              # symbols into the superframe, after VNO 1's slot has ended
REWRITE_READ = 2350
OLD_L0, OLD_UWSEL = 70, 3
NEW_L0, NEW_UWSEL = 68, 0


def _base():
    # imported late, because scenario.py imports this module for its table
    from . import scenario
    return scenario


def car_ctrl_rewrite_in_flight():
    """Carrier 0 at 10 Msym/s carries a burst of VNO 2 and then one of VNO 1 in every superframe. While VNO 1's
    burst is past its header, CAR_CTRL is written with EN = 0, then with EN = 0 and a new L0 and UWSEL, then
    with EN = 1, 150 to 550 clocks after the last header symbol left the matched filter. That burst must end as
    'overrun' or 'carrier disabled', with no record and no header drop. The carrier is then disabled again,
    set back to its first fields and enabled one clock before the next strobe, so VNO 2's bursts after every
    rewrite are records compared with the model."""
    base = _base()
    rng = gen.rng_for('car_ctrl_rewrite_in_flight/impairments')
    car = gen.Carrier(index=0, rate=REWRITE_RATE, centre=6.5e6, rolloff=1, uwsel=OLD_UWSEL, l0=OLD_L0, win=16,
                      loop=0xA5, amplitude=6000.0)
    rewritten = dataclasses.replace(car, l0=NEW_L0, uwsel=NEW_UWSEL)
    vnos = [base.Vno(1, ring_base=0x10000000, ring_log2=6, ring_stride=3, plan_base=0, plan_cap=4),
            base.Vno(2, ring_base=0x10100000, ring_log2=6, ring_stride=3, plan_base=8, plan_cap=4)]
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    both = [gen.Slot(0, 2, REWRITE_FIRST, REWRITE_SLOT, 0x08), gen.Slot(0, 1, REWRITE_HELD, REWRITE_SLOT, 0x08)]
    plans = [both] * len(REWRITE_OFFSETS) + [both[:1]]
    sends = [[base.Transmit(impairment=base._impairment(rng)) for _ in plan] for plan in plans]
    # VNO 1's plan is loaded again at every strobe, so the last superframe has no slot of it
    phase = base.Phase(superframe_symbols=REWRITE_SUPERFRAME, plans=plans, sends=sends, swap_each=True,
                       swap_vnos=[1])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    # The last header symbol leaves the matched filter its filter delay and pipeline latency after its centre
    # is on air, which pipeline_delay gives less the search half-width.
    cps = int(car.clocks_per_symbol)
    period = REWRITE_SUPERFRAME * cps
    header_out = ((REWRITE_HELD + OLD_L0 + 32 - 1) * cps + base.pipeline_delay(car)
                  + base.search_halfwidth(car) * cps)
    ctrl = base.car_reg(0, base.CAR_CTRL)
    stat = base.stat_reg
    late_ops, writes, enables = [], [], []
    for number, offset in enumerate(REWRITE_OFFSETS):
        # the T line is the ADC line, and the first write's access phase comes two clocks later
        at = number * period + header_out + offset - 2
        late_ops.append((0, at / cps, [
            'W %05x %08x' % (ctrl, base.car_ctrl(car, 0)),
            'W %05x %08x' % (ctrl, base.car_ctrl(rewritten, 0)),
            'W %05x %08x' % (ctrl, base.car_ctrl(rewritten, 1))]))
        writes.append((0, number * REWRITE_SUPERFRAME + REWRITE_DISABLE, ctrl, base.car_ctrl(car, 0)))
        enables.append((0, number + 1, 0, -1))

        # VNO 1 so far: every window ended by the disable, none as a record or a header drop
        count = number + 1
        late_ops.append((0, number * REWRITE_SUPERFRAME + REWRITE_READ, [
            'R %05x %08x ffffffff' % (stat(1, records.EVT_WINDOW), count),
            'RSUM %05x %05x %08x' % (stat(1, records.EVT_DROP['overrun']),
                                     stat(1, records.EVT_DROP['carrier_disabled']), count),
            'R %05x %08x ffffffff' % (stat(1, records.EVT_DROP['header_error']), 0),
            'R %05x %08x ffffffff' % (stat(1, records.EVT_DROP['header_mismatch']), 0),
            'R %05x %08x ffffffff' % (stat(1, records.EVT_DROP['no_detect']), 0),
            'R %05x %08x ffffffff' % (stat(1, records.EVT_RECORD), 0)]))

    def check(sc, outcomes, back):
        second = [outcome for window, outcome in outcomes if window.vno == 2]
        if second != ['record'] * len(plans):
            raise ValueError('car_ctrl_rewrite_in_flight: VNO 2 outcomes %s' % second)

    # VNO 1's outcomes are the rewrite's, which the model does not see, so its records and counters are left to
    # the reads above and to the testbench, which expects no record of it
    return base.Scenario('car_ctrl_rewrite_in_flight', [car], vnos, modcods, [1], [phase], noise_sigma=sigma,
                         late_ops=late_ops, late_writes=writes, strobe_enables=enables, unchecked=[1], check=check)


SCENARIOS = {
    'car_ctrl_rewrite_in_flight': car_ctrl_rewrite_in_flight,
}
