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


SCENARIOS = {
    'ship_motion': ship_motion,
    'ship_motion_fade': ship_motion_fade,
}
