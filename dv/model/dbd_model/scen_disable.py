from . import channel, gen

SUPERFRAME = 1100               # symbols, 8,800 clocks
STARTS = (60, 81, 100, 73)      # slot start of each pair of superframes in turn, so the span ends in other lanes
PULSES = 40
PULSE_STEP = 2                  # clocks between the disables of consecutive pulses, against the estimated result
PULSE_FIRST = -56               # first disable against the estimated result
QPSK = (1 << 16) | (1 << 2) | 0     # n1536_r1_2
PSK8 = (1 << 16) | (2 << 2) | 1     # n1536_r2_3


def _base():
    # imported late, because scenario.py imports this module for its table
    from . import scenario
    return scenario


def result_estimate(car, start, since):
    """Clocks from the strobe to the engine's result for a window at `start` on an epoch whose first sample
    entered the ddc `since` clocks before the strobe. The epoch counts samples from 1 and fills a word every
    4 samples, so the span is written with the word that holds its last sample, about one pipeline latency
    after that word's last sample enters the ddc. The engine then needs about 2 L0 + 4W + 53 clocks (det note,
    acquisition engine)."""
    base = _base()
    period = int(car.clocks_per_symbol) // 2
    win = base.search_halfwidth(car)
    marker = since // period + 1
    last = marker + 2 * start + base.filter_delay_samples(car) + 2 * win + 2 * car.l0 - 1
    word_end = 4 * (last // 4) + 3
    return (word_end - 1) * period - since + base.sample_latency(car) + 2 * car.l0 + 4 * win + 53


def disable_at_acq_result():
    """One 10 Msym/s carrier with one burst per superframe. In every odd superframe CAR_CTRL.EN is written low for
    3 to 8 clocks near the end of the window's acquisition, stepped over about 90 clocks around the result, and the
    burst of that superframe must end once as a drop. Every burst of an even superframe must give its record."""
    base = _base()
    rng = gen.rng_for('disable_at_acq_result/impairments')
    car = gen.Carrier(index=0, rate=10e6, centre=2.5e6, rolloff=1, uwsel=1, l0=64, loop=0xA5, amplitude=12000.0)
    vno = base.Vno(1, ring_base=0x10000000, ring_log2=6, ring_stride=3, plan_base=0, plan_cap=4)
    modcods = {3: QPSK, 4: PSK8}

    superframe_clocks = SUPERFRAME * int(car.clocks_per_symbol)
    since = base.SETTLE + superframe_clocks
    plans, sends, pulses = [], [], []
    for number in range(2 * PULSES + 1):
        pair = number // 2
        start = STARTS[pair % len(STARTS)]
        plans.append([gen.Slot(0, 1, start, 940, 0x18)])
        sends.append([base.Transmit(modcod_index=3 if number % 4 < 2 else 4, impairment=base._impairment(rng))])
        if number % 2:
            # the superframe before has the same slot and epoch, and its DETECT places the pulse in the run
            j = result_estimate(car, start, since) + PULSE_FIRST + PULSE_STEP * pair
            clocks = 3 + pair % 6
            pulses.append((0, number, 0, j, clocks))
            # the enable at the end of P + j + clocks starts the next epoch on the following ADC line
            since = 2 * superframe_clocks - j - clocks - 1
    phase = base.Phase(superframe_symbols=SUPERFRAME, plans=plans, sends=sends, swap_each=True)
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    return base.Scenario('disable_at_acq_result', [car], [vno], modcods, [1, 2], [phase], noise_sigma=sigma,
                         carrier_pulses=pulses, checking=True, minimum_aborts=0)


SCENARIOS = {
    'disable_at_acq_result': disable_at_acq_result,
}
