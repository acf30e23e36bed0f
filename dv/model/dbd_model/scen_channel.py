import numpy as np

from . import channel, gen, trk

QPSK_SHORT = (1 << 16) | (1 << 2) | 0            # QPSK, n1536_r1_2
SHIP_ESNO = 6.0
FADE_ESNO = 3.5
TERMINAL_OFFSET_HZ = 3000.0


def _ship(rng, rate, esno):
    """One burst from a ship's terminal: its own offset, the Doppler of heave and roll, the BUC's phase noise."""
    doppler, ramp = channel.ship_motion(rng)
    return channel.Impairment(esno_db=esno,
                              freq_hz=float(rng.uniform(-TERMINAL_OFFSET_HZ, TERMINAL_OFFSET_HZ)) + doppler,
                              doppler_hz_per_s=ramp, phase=float(rng.uniform(0, 2 * np.pi)),
                              phase_noise=channel.buc_phase_noise(rate), timing=float(rng.uniform(-0.3, 0.3)))


def pilot_wraps(back):
    """Bursts per carrier whose pilot phase passes through half a cycle, from the symbols lre sends to trk."""
    results = {}
    for car, _, bits, _ in back.stages['hdr_res']:
        results.setdefault(car, []).append(bits)
    bursts = {}
    header, payload = {}, {}
    for car, kind, _, i, q, _ in back.stages['lre_sym']:
        if kind == trk.KIND_HDR:
            header.setdefault(car, []).append((i, q))
        elif kind == trk.KIND_PAY:
            payload.setdefault(car, []).append((i, q))
        elif kind == trk.KIND_END:
            if len(header.get(car, [])) == 32:
                bits = results[car].pop(0)
                phases = trk.anchor_phases(header[car], bits, payload.get(car, []))
                bursts.setdefault(car, []).append(trk.half_cycle_wraps(phases))
            header[car], payload[car] = [], []
    return bursts


def _check_ship_motion(sc, outcomes, back, esno):
    lost = [(w.car, w.sfn, w.slot, outcome) for w, outcome in outcomes if outcome != 'record']
    if lost:
        raise ValueError('%s: model loses bursts %s' % (sc.name, lost))
    wraps = pilot_wraps(back)
    wrapped = sum(1 for counts in wraps.values() for count in counts if count)
    errors = [rec.esno / 256.0 - esno for recs in back.records.values() for rec in recs]
    crc_fail = sum(not rec.crc_ok for recs in back.records.values() for rec in recs)
    print('%s model: %d records, %d CRC failures, pilot phase wraps in %d bursts (%s), '
          'Es/N0 estimate bias %+.2f dB, spread %.2f dB' % (
              sc.name, len(errors), crc_fail, wrapped,
              ', '.join('carrier %d: %d of %d' % (car, sum(1 for n in counts if n), len(counts))
                        for car, counts in sorted(wraps.items())),
              float(np.mean(errors)), float(np.std(errors))))
    if not wrapped:
        raise ValueError('%s: no burst has a pilot phase wrap' % sc.name)


def _ship_scenario(name, esno):
    """Three terminals on ships at 0.5, 1 and 3 Msym/s, QPSK rate 1/2 N = 1536, all at one Es/N0, each burst with
    its own offset, the Doppler shift and ramp of heave and roll at 14 GHz and the BUC's phase noise (see the
    channel model). The two slower carriers use L0 = 32, where the frequency error that lre leaves at 6 dB is
    about 1.3e-3 cycles per symbol rms, so the pilot phase drifts by about a cycle over the 816 payload symbols
    and often passes through half a cycle. The model checks that some burst wraps and reports the Es/N0
    estimate against the channel's, and the testbench reports the same from the records read back."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for(name + '/impairments')
    sigma = channel.sigma_for(esno, 3000.0, 3e6)
    carriers = []
    for index, (rate, centre, l0, uwsel) in enumerate(((0.5e6, -10e6, 32, 1), (1e6, 2e6, 32, 2), (3e6, 14e6, 64, 3))):
        carriers.append(gen.Carrier(index=index, rate=rate, centre=centre, rolloff=1, uwsel=uwsel, l0=l0, win=16,
                                    loop=0xA5, amplitude=float(channel.amplitude_for(esno, sigma, rate))))
    vnos = [Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_log2=5, ring_stride=3, plan_base=16 * v, plan_cap=8)
            for v in range(3)]

    # a superframe of 1,000 symbols of the slowest carrier: one slot on it, two and six on the faster ones
    slots = [gen.Slot(0, 0, 16, 900, 0x08)]
    slots += [gen.Slot(1, 1, 16 + 984 * k, 900, 0x08) for k in range(2)]
    slots += [gen.Slot(2, 2, 16 + 960 * k, 940, 0x08) for k in range(6)]
    rates = {c.index: c.rate for c in carriers}
    sends = [[Transmit(modcod_index=3, impairment=_ship(rng, rates[s.carrier], esno)) for s in slots] for _ in range(2)]
    phase = Phase(superframe_symbols=1000, plans=[slots, slots], sends=sends)
    true_esno = channel.esno_of(carriers[0].amplitude, sigma, carriers[0].rate)
    return Scenario(name, carriers, vnos, {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                    target=('esno', int(round(100 * true_esno))),
                    check=lambda sc, outcomes, back: _check_ship_motion(sc, outcomes, back, esno))


def ship_motion():
    return _ship_scenario('ship_motion', SHIP_ESNO)


def ship_motion_fade():
    """The same terminals 2.5 dB lower, near the decoding threshold of the code."""
    return _ship_scenario('ship_motion_fade', FADE_ESNO)


# BURSTS OFF THE SAMPLE GRID

OFF_GRID_ESNO = 15.0
OFF_GRID_RATE = 10e6
OFF_GRID_SLOT = 720             # symbols, the longest burst being 8PSK with L0 = 96 (672 symbols)
OFF_GRID_SLOTS = 10             # per carrier and superframe
PSK8_R23 = (1 << 16) | (2 << 2) | 1
APSK16_R34 = (1 << 16) | (3 << 2) | 2
ESNO_BIAS_LIMIT = 0.25          # tracking note, Accuracy of the burst estimate


def mf_count_at(clock):
    """mf sample count, fractional, at which a symbol centred on ADC line `clock` of the epoch lies.

    On a 10 Msym/s carrier, sample n is centred on line 4 n - 78: one halfband stage (output k centred on
    input 2k - 8), a Farrow step of 2 whose fraction stays 0 (output k is ddc sample 2k - 1) and the RRC
    centre 16 outputs back.
    """
    return (clock + 78) / 4.0


def grid_timing(offset):
    """Impairment.timing, within a quarter symbol, that places a preamble `offset` samples after the mf grid.

    A slot starts a multiple of 4 lines after the epoch's first line (SETTLE, whole superframes and 8 lines
    a symbol), so the offset depends on the timing alone."""
    from .scenario import SETTLE  # scenario imports this module
    count = mf_count_at(SETTLE)
    shift = (offset - (count - round(count))) / 2.0
    return (shift + 0.25) % 0.5 - 0.25


def _check_esno_off_grid(sc, outcomes, back):
    lost = [(w.car, w.sfn, w.slot, outcome) for w, outcome in outcomes if outcome != 'record']
    if lost:
        raise ValueError('%s: model loses bursts %s' % (sc.name, lost))
    errors = {}
    for recs in back.records.values():
        for rec in recs:
            errors.setdefault(rec.carrier, []).append(rec.esno / 256.0 - OFF_GRID_ESNO)
    every = [e for values in errors.values() for e in values]
    bias = float(np.mean(every))
    print('%s model: %d records, Es/N0 bias %+.2f dB (%s)' % (
        sc.name, len(every), bias, ', '.join('L0 = %d: %+.2f dB over %d' % (
            sc.carriers[car].l0, float(np.mean(values)), len(values)) for car, values in sorted(errors.items()))))
    if abs(bias) > ESNO_BIAS_LIMIT:
        raise ValueError('%s: Es/N0 bias %+.2f dB is outside +/-%.2f dB' % (sc.name, bias, ESNO_BIAS_LIMIT))


def esno_off_grid():
    """Two 10 Msym/s carriers, one with L0 = 32 and one with L0 = 96, each like a terminal locked to the
    network clock: 20 bursts at 15 dB, each 0.28 to 0.34 sample before or after the matched filter's sample grid,
    8PSK rate 2/3 and 16APSK rate 3/4 (ring ratio 2.5 and 3.19) at N = 1536, with offsets within a quarter of
    the lre range. The noise is white over (1 + roll-off) times the symbol rate around each carrier, so the
    Es/N0 at the matched filter output is the channel's, and the model checks the mean bias of the records."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('esno_off_grid/impairments')
    level = 3000.0
    sigma = channel.sigma_for(OFF_GRID_ESNO, level, OFF_GRID_RATE)
    carriers = [gen.Carrier(index=c, rate=OFF_GRID_RATE, centre=centre, rolloff=1, uwsel=c + 1, l0=l0, win=16,
                            loop=0xA5, amplitude=level) for c, (centre, l0) in enumerate(((-20e6, 32), (20e6, 96)))]
    vnos = [Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_log2=5, ring_stride=4, plan_base=32 * v, plan_cap=16)
            for v in range(2)]
    modcods = {1: PSK8_R23, 2: APSK16_R34 | (80 << 6), 3: APSK16_R34 | (102 << 6)}
    slots = [gen.Slot(c, c, 16 + OFF_GRID_SLOT * k, OFF_GRID_SLOT - 20, 0x0E) for c in range(2)
             for k in range(OFF_GRID_SLOTS)]
    sends = []
    for _ in range(2):
        superframe = []
        for slot in slots:
            offset = float(rng.uniform(0.28, 0.34)) * float(rng.choice((-1, 1)))
            span = OFF_GRID_RATE / (carriers[slot.carrier].l0 // 2 + 1) / 4
            impairment = channel.Impairment(esno_db=OFF_GRID_ESNO, freq_hz=float(rng.uniform(-span, span)),
                                            phase=float(rng.uniform(0, 2 * np.pi)), timing=grid_timing(offset))
            superframe.append(Transmit(modcod_index=int(rng.integers(1, 4)), impairment=impairment))
        sends.append(superframe)
    phase = Phase(superframe_symbols=OFF_GRID_SLOTS * OFF_GRID_SLOT + 40, plans=[slots, slots], sends=sends)
    return Scenario('esno_off_grid', carriers, vnos, modcods, [2, 3], [phase], noise_sigma=sigma, noise_band=1.25,
                    target=('esno', int(round(100 * OFF_GRID_ESNO))), check=_check_esno_off_grid)


SCENARIOS = {
    'ship_motion': ship_motion,
    'ship_motion_fade': ship_motion_fade,
    'esno_off_grid': esno_off_grid,
}
