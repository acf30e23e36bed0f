#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dbd_model import dmp, gen, hdr, lre, rm, symbols, trk  # noqa: E402

ESNO_POINTS_DB = (0.0, 3.0, 6.0, 9.0, 12.0, 15.0)
MODULATIONS = (('QPSK', dmp.MOD_QPSK), ('8PSK', dmp.MOD_8PSK), ('16APSK', dmp.MOD_16APSK))
CODEWORDS = (1536, 6144)
PREAMBLES = (32, 96)
BIAS_LIMIT_DB = 0.25
SPREAD_FACTOR = 1.25
AMPLITUDES = (1500.0, 6000.0, 12000.0)
FREQ_SPAN = 0.5
GAMMA = 91                 # ring ratio 2.84 in Q3.5
HEADER_SYMS = 32
PERIOD = trk.SEG_SYMS + trk.PILOT_SYMS


def modcod(mod, n):
    return mod | (GAMMA << 6) | (int(n == 6144) << 14) | (1 << hdr.MC_VALID_BIT)


def segments_of(mc):
    return dmp.codeword_bits(mc) // dmp.bits_per_symbol(mc) // trk.SEG_SYMS


def crb_db(esno_db, known):
    """Cramer-Rao bound of data-aided Es/N0 estimation on known symbols, as a standard deviation in dB."""
    rho = 10 ** (esno_db / 10)
    return 10 / math.log(10) * math.sqrt((1 + 2 / rho) / known)


# BURST AT THE LRE INPUT

def burst(rng, l0, mc, esno_db):
    """Symbol-spaced samples of one burst from an ideal front end: (i, q, UW indices, header word)."""
    segments = segments_of(mc)
    m = dmp.bits_per_symbol(mc)
    uw = rng.integers(0, 4, l0)
    h6 = int(rng.integers(0, 64))
    k = np.arange(HEADER_SYMS)
    header = (1 - 2 * rm.encode(h6).astype(np.int64)) * np.exp(1j * (np.pi / 4 + k * np.pi / 2))
    data = dmp.symbol_points(mc, rng.integers(0, 2, segments * trk.SEG_SYMS * m))
    payload = np.concatenate([data.reshape(segments, trk.SEG_SYMS),
                              np.full((segments, trk.PILOT_SYMS), symbols.qpsk(0))], axis=1).ravel()
    values = np.concatenate([symbols.qpsk(uw), header, payload])

    amplitude = float(rng.choice(AMPLITUDES))
    freq = rng.uniform(-FREQ_SPAN, FREQ_SPAN) / (l0 // 2 + 1)
    phase = rng.uniform(0, 2 * math.pi)
    sigma = amplitude * math.sqrt(0.5 / 10 ** (esno_db / 10))
    n = np.arange(len(values))
    received = amplitude * values * np.exp(1j * (2 * math.pi * freq * n + phase))
    received += sigma * (rng.standard_normal(len(values)) + 1j * rng.standard_normal(len(values)))
    i = np.clip(np.floor(received.real + 0.5), -32768, 32767).astype(np.int64)
    q = np.clip(np.floor(received.imag + 0.5), -32768, 32767).astype(np.int64)
    return i, q, uw, h6


# ESTIMATE FROM THE KNOWN SYMBOLS

def known_estimate(i, q, uw, segments):
    """(decoded header word, esno) from lre's estimate and derotation of the known symbols and trk's sums.

    Only the preamble, header and pilot symbols are derotated. lre derotates every symbol independently by
    its index in the burst, and trk's estimate reads no data symbol, so the result equals the full stream's.
    """
    l0 = len(uw)
    freq, theta = lre.estimate(i[:l0], q[:l0], uw)

    def derotated(index):
        return lre.derotate(i[index], q[index], theta, freq, index)

    preamble = trk.Block()
    for index in range(l0):
        preamble.add(*derotated(index), *trk.known_point(trk.KIND_PRE, 0, int(uw[index]), 0))
    head = [derotated(l0 + k) for k in range(HEADER_SYMS)]
    h6, bits, _ = hdr.decode([x for x, _ in head], [y for _, y in head])
    header = trk.Block()
    for k, (x, y) in enumerate(head):
        header.add(x, y, *trk.known_point(trk.KIND_HDR, k, 0, int(bits[k])))

    sums = [trk.block_power(trk.cordic(preamble.c_re, preamble.c_im)[1], preamble.count) +
            trk.block_power(trk.cordic(header.c_re, header.c_im)[1], HEADER_SYMS),
            preamble.energy + header.energy, preamble.count + HEADER_SYMS, 2]
    for segment in range(segments):
        pilots = trk.Block()
        start = l0 + HEADER_SYMS + segment * PERIOD + trk.SEG_SYMS
        for index in range(start, start + trk.PILOT_SYMS):
            pilots.add(*derotated(index), 1, 1)
        sums[0] += trk.block_power(trk.cordic(pilots.c_re, pilots.c_im)[1], trk.PILOT_SYMS)
        sums[1] += pilots.energy
        sums[2] += trk.PILOT_SYMS
        sums[3] += 1
    return h6, trk.estimate(*sums)[0]


def stream_estimate(i, q, uw, mc):
    """esno of the same burst through the model's lre and trk streams, symbol by symbol."""
    l0 = len(uw)
    front = lre.Stream()
    for index in range(len(i)):
        if index < l0:
            kind, last, tag = trk.KIND_PRE, int(index == l0 - 1), int(uw[index])
        elif index < l0 + HEADER_SYMS:
            kind, last, tag = trk.KIND_HDR, int(index == l0 + HEADER_SYMS - 1), 0
        else:
            kind, last, tag = trk.KIND_PAY, int(index == len(i) - 1), 0
        front.symbol(0, kind, last, int(i[index]), int(q[index]), tag)
    front.symbol(0, trk.KIND_END, 1, 0, 0, 0)

    back = trk.Stream()
    header = []
    for _, kind, last, x, y, tag in front.output:
        back.symbol(0, kind, last, x, y, tag)
        if kind == trk.KIND_HDR:
            header.append((x, y))
            if last:
                _, bits, _ = hdr.decode([a for a, _ in header], [b for _, b in header])
                back.header_result(0, 1, hdr.bits_word(bits), mc)
    if len(back.ends) != 1:
        raise ValueError('trk stream gave %d burst ends' % len(back.ends))
    return back.ends[0][2]


# MEASUREMENT

def point(rng, l0, mc, esno_db, bursts):
    segments = segments_of(mc)
    errors = []
    header_errors = 0
    tries = 0
    while len(errors) < bursts:
        tries += 1
        if tries > 2 * bursts:
            raise ValueError('%d header errors in %d bursts' % (header_errors, tries - 1))
        i, q, uw, sent = burst(rng, l0, mc, esno_db)
        decoded, esno = known_estimate(i, q, uw, segments)
        if tries == 1:
            full = stream_estimate(i, q, uw, mc)
            if full != esno:
                raise ValueError('known-symbol path gives %d, trk stream %d' % (esno, full))
        if decoded != sent:
            header_errors += 1
            continue
        if esno in (trk.ESNO_NONE, 32767):
            raise ValueError('estimate %d is out of range' % esno)
        errors.append(esno / 256.0 - esno_db)
    errors = np.array(errors)
    return float(np.mean(errors)), float(np.std(errors, ddof=1)), header_errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--bursts', type=int, default=200)
    parser.add_argument('--seed', default='esno_target')
    args = parser.parse_args()

    start = time.time()
    print('Es/N0 estimate on the model lre and trk stages, ideal front end, %d bursts a point' % args.bursts)
    print('bound: |bias| <= %.2f dB, spread <= %.2f x CRB = %.2f x 4.343 sqrt((1 + 2/rho) / n) dB'
          % (BIAS_LIMIT_DB, SPREAD_FACTOR, SPREAD_FACTOR))
    print('%-7s %5s %3s %4s %6s %8s %7s %7s %7s %4s  %s'
          % ('mod', 'N', 'L0', 'n', 'Es/N0', 'bias', 'spread', 'CRB', 'limit', 'hdr', 'result'))
    failures = 0
    points = 0
    for name, mod in MODULATIONS:
        for n in CODEWORDS:
            mc = modcod(mod, n)
            for l0 in PREAMBLES:
                known = l0 + HEADER_SYMS + segments_of(mc) * trk.PILOT_SYMS
                for esno_db in ESNO_POINTS_DB:
                    rng = gen.rng_for('%s/%s/n%d/l%d/%gdB' % (args.seed, name.lower(), n, l0, esno_db))
                    bound = crb_db(esno_db, known)
                    limit = SPREAD_FACTOR * bound
                    points += 1
                    try:
                        bias, spread, header_errors = point(rng, l0, mc, esno_db, args.bursts)
                    except ValueError as error:
                        failures += 1
                        print('%-7s %5d %3d %4d %6.1f  no figure: %s' % (name, n, l0, known, esno_db, error))
                        continue
                    good = (math.isfinite(bias) and math.isfinite(spread) and abs(bias) <= BIAS_LIMIT_DB and
                            spread <= limit)
                    failures += 0 if good else 1
                    print('%-7s %5d %3d %4d %6.1f %+8.2f %7.2f %7.2f %7.2f %4d  %s'
                          % (name, n, l0, known, esno_db, bias, spread, bound, limit, header_errors,
                             'pass' if good else 'FAIL'))
    print('%s: Es/N0 estimate accuracy, %d of %d points outside the bound, in %.0f s'
          % ('PASS' if failures == 0 else 'FAIL', failures, points, time.time() - start))
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
