#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dbd_model import channel, codes, ddc, det, gen, hdr, lre, mf, trk  # noqa: E402
from dbd_model import scenario as top  # noqa: E402
from dbd_model.scen_channel import mf_count_at  # noqa: E402

ESNO_POINTS_DB = (0.0, 5.0, 10.0, 15.0)
MODULATIONS = (('QPSK', 0, 1), ('8PSK', 1, 2), ('16APSK', 2, 3))     # name, modulation, code n1536 r1/2, 2/3, 3/4
PREAMBLES = (32, 96)
OFFSETS = (0.0, 0.1, 0.2, 0.3, 0.4, 0.5, None)                     # samples off the grid, None for uniform
BIAS_LIMIT_DB = 0.25
SPREAD_FACTOR = 1.25
RATE = 10e6
CENTRE = 5e6
AMPLITUDES = (1500.0, 3000.0, 6000.0)
GAMMAS = (80, 102)                 # ring ratio 2.5 to 3.2 in Q3.5
FREQ_SPAN = 0.25                   # of the lre range 1 / (T (L0 / 2 + 1))
STROBE = 2000
START = 16
ETA = 0x4000
LOOP = 0xA5


def crb_db(esno_db, known):
    rho = 10 ** (esno_db / 10)
    return 10 / math.log(10) * math.sqrt((1 + 2 / rho) / known)


# ONE BURST THROUGH THE MODEL CHAIN

def burst_estimate(rng, code_table, uw_table, mod, code_index, l0, esno_db, offset):
    """(Es/N0 error in dB, timing field error in samples, header right) of one burst, None if not detected.
    The timing error takes the sign of the offset, so a negative one lies toward the grid.

    The burst is placed `offset` samples (either sign) off the mf grid, and the noise is white over the
    carrier's band of (1 + roll-off) times the symbol rate, so the Es/N0 at the mf output is the channel's.
    """
    rolloff = int(rng.integers(0, 3))
    amplitude = float(rng.choice(AMPLITUDES))
    car = gen.Carrier(index=0, rate=RATE, centre=CENTRE, rolloff=rolloff, uwsel=int(rng.integers(0, 4)), l0=l0,
                      win=16, loop=LOOP, amplitude=amplitude)
    cps = car.clocks_per_symbol
    gamma = int(rng.integers(GAMMAS[0], GAMMAS[1] + 1)) if mod == 2 else 0
    modcod = gen.ModCod(mod=mod, code=code_index, gamma=gamma)
    burst = gen.build_burst(rng, code_table[code_index], modcod, 2, 1, 0, l0, uw_table[car.uwsel])
    mc = (1 << hdr.MC_VALID_BIT) | (gamma << 6) | (code_index << 2) | mod

    # timing against the grid
    if offset is None:
        offset = float(rng.uniform(-0.5, 0.5))
    elif rng.integers(0, 2):
        offset = -offset
    side = -1 if offset < 0 else 1
    slot_clock = STROBE + START * cps
    on_grid = slot_clock + (-4 * mf_count_at(slot_clock)) % 4
    first = on_grid + 4 * offset
    impairment = channel.Impairment(esno_db=esno_db, phase=float(rng.uniform(0, 2 * math.pi)),
                                    freq_hz=float(rng.uniform(-FREQ_SPAN, FREQ_SPAN) * RATE / (l0 // 2 + 1)),
                                    timing=(first - slot_clock) / cps)

    # channel, ddc and mf
    total = int(slot_clock + burst.n_symbols * cps + 2000)
    timeline = np.zeros(total, dtype=np.complex128)
    begin, wave = channel.burst_waveform(burst, car, slot_clock, impairment, rng)
    timeline[begin:begin + len(wave)] += wave
    sigma = channel.sigma_for(esno_db, amplitude, RATE)
    timeline = channel.add_band_noise(timeline, sigma, [(CENTRE, (1 + car.beta) * RATE)], rng)
    adc_i, adc_q = channel.to_adc(timeline)
    d_i, d_q, sf, sfn, _ = ddc.run_steady(adc_i, adc_q, [(STROBE, 1)], car.nco(), car.decim())
    out = mf.epoch(d_i, d_q, sf, sfn, car.mfstep(), car.rolloff)
    ri = np.zeros(len(out['i']) + 8, dtype=np.int64)
    rq = np.zeros(len(out['q']) + 8, dtype=np.int64)
    ri[out['count']] = out['i']
    rq[out['count']] = out['q']
    marker = int(out['count'][np.flatnonzero(out['sf'])[0]])

    # det
    p0 = det.nominal_position(marker, START, top.filter_delay_samples(car))
    acq = det.acquire(ri, rq, p0, l0, top.search_halfwidth(car), uw_table[car.uwsel], ETA)
    if not acq.detect:
        return None
    timing_error = side * ((p0 + acq.timing / 256.0) - mf_count_at(first))
    track = det.Track(ri, rq, acq.pos0, l0, LOOP)
    record = det.Burst(det.Window(0, 1, 0, START, 0, 0, 1), acq, l0, uw_table[car.uwsel], 0, track)
    det.collect(record)
    det.payload(record, mc)

    # lre, hdr and trk
    front = lre.Stream()
    for kind, last, i, q, tag in det.stream(record, det.END_DONE):
        front.symbol(0, kind, last, i, q, tag)
    back = trk.Stream()
    header = []
    right = False
    for _, kind, last, i, q, tag in front.output:
        if kind == trk.KIND_HDR:
            header.append((i, q))
            if last:
                h6, bits, _ = hdr.decode([x for x, _ in header], [y for _, y in header])
                right = h6 == burst.header
                back.header_result(0, 1, hdr.bits_word(bits), mc)
        back.symbol(0, kind, last, i, q, tag)
    return back.ends[0][2] / 256.0 - esno_db, timing_error, right


def point(job):
    seed, name, mod, code_index, l0, esno_db, offset, bursts = job
    rng = gen.rng_for('%s/%s/l%d/%gdB/%s' % (seed, name.lower(), l0, esno_db,
                                              'uniform' if offset is None else '%.2f' % offset))
    code_table = codes.load()
    uw_table = gen.uw_table('uw_table')
    errors, timings = [], []
    missed = header_errors = 0
    while len(errors) < bursts:
        if missed + header_errors > bursts:
            break
        result = burst_estimate(rng, code_table, uw_table, mod, code_index, l0, esno_db, offset)
        if result is None:
            missed += 1
            continue
        error, timing, right = result
        timings.append(timing)
        if not right:
            header_errors += 1
            continue
        errors.append(error)
    return job, np.array(errors), np.array(timings), missed, header_errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--bursts', type=int, default=100)
    parser.add_argument('--seed', default='esno_timing')
    parser.add_argument('--jobs', type=int, default=1)
    parser.add_argument('--esno', help='comma-separated Es/N0 points in dB, default all')
    args = parser.parse_args()
    points = ESNO_POINTS_DB if args.esno is None else tuple(float(x) for x in args.esno.split(','))

    start = time.time()
    print('Es/N0 estimate through the model ddc, mf, det, lre and trk, one carrier at 10 Msym/s, N = 1,536, '
          '%d bursts a point' % args.bursts)
    print('offset: samples off the mf grid, either sign, or uniform over the sample; timing: field minus true start')
    print('bound: |bias| <= %.2f dB; spread shown against 1.25 x CRB' % BIAS_LIMIT_DB)
    print('%-7s %3s %6s %7s %7s %7s %7s %8s %7s %4s %4s  %s' % ('mod', 'L0', 'Es/N0', 'offset', 'bias', 'spread',
                                                              'limit', 'timing', 'rms', 'miss', 'hdr', 'result'))
    jobs = [(args.seed, name, mod, code_index, l0, esno_db, offset, args.bursts)
            for esno_db in points for name, mod, code_index in MODULATIONS for l0 in PREAMBLES for offset in OFFSETS]
    failures = 0
    with Pool(args.jobs) as pool:
        for job, errors, timings, missed, header_errors in pool.imap(point, jobs):
            _, name, mod, code_index, l0, esno_db, offset, _ = job
            known = l0 + 32 + 1536 // (mod + 2) // 16
            limit = SPREAD_FACTOR * crb_db(esno_db, known)
            label = 'uniform' if offset is None else '%.2f' % offset
            if len(errors) < args.bursts:
                failures += 1
                print('%-7s %3d %6.1f %7s  no figure: %d of %d bursts, %d missed, %d header errors'
                      % (name, l0, esno_db, label, len(errors), args.bursts, missed, header_errors))
                continue
            bias = float(np.mean(errors))
            spread = float(np.std(errors, ddof=1))
            good = math.isfinite(bias) and abs(bias) <= BIAS_LIMIT_DB
            failures += 0 if good else 1
            print('%-7s %3d %6.1f %7s %+7.2f %7.2f %7.2f %+8.3f %7.3f %4d %4d  %s'
                  % (name, l0, esno_db, label, bias, spread, limit, float(np.mean(timings)),
                     float(np.sqrt(np.mean(timings ** 2))), missed, header_errors, 'pass' if good else 'FAIL'),
                  flush=True)
    print('%s: Es/N0 bias through det at any timing, %d of %d points outside the bound, in %.0f s'
          % ('PASS' if failures == 0 else 'FAIL', failures, len(jobs), time.time() - start))
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
