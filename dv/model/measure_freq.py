#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dbd_model import gen, lre  # noqa: E402

L0 = 64
LAGS = L0 // 2
ESNO_DB = 3.0
LIMIT_DB = 1.5
AMPLITUDE = 8192


def mcrb(l0, esno):
    """Modified Cramer-Rao bound of data-aided frequency estimation, (cycles per symbol)^2."""
    return 3.0 / (2 * math.pi ** 2 * l0 * (l0 * l0 - 1) * esno)


def run(rng, trials, span):
    esno = 10 ** (ESNO_DB / 10)
    sigma = AMPLITUDE * math.sqrt(0.5 / esno)
    k = np.arange(L0)
    limit = 1.0 / (LAGS + 1)
    errors = np.zeros(trials)
    for trial in range(trials):
        offset = rng.uniform(-span, span) * limit
        uw = rng.integers(0, 4, L0)
        c = ((1 - 2 * (uw & 1)) + 1j * (1 - 2 * (uw >> 1))) / math.sqrt(2)
        r = AMPLITUDE * c * np.exp(1j * (2 * math.pi * offset * k + rng.uniform(0, 2 * math.pi)))
        r += sigma * (rng.standard_normal(L0) + 1j * rng.standard_normal(L0))
        i = np.clip(np.floor(r.real + 0.5), -32768, 32767).astype(np.int64)
        q = np.clip(np.floor(r.imag + 0.5), -32768, 32767).astype(np.int64)
        freq, _ = lre.estimate(i, q, uw)
        errors[trial] = lre.freq_to_float(freq) - offset
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--trials', type=int, default=6000)
    parser.add_argument('--seed', default='freq_target')
    args = parser.parse_args()

    start = time.time()
    bound = mcrb(L0, 10 ** (ESNO_DB / 10))
    print('L0 = %d, N = %d, Es/N0 = %.1f dB, MCRB = 3 / (2 pi^2 L0 (L0^2 - 1) Es/N0) = %.3e, RMS %.3e cycles/symbol'
          % (L0, LAGS, ESNO_DB, bound, math.sqrt(bound)))
    status = 0
    for span, name in ((0.8, 'target'), (0.95, 'edge')):
        errors = run(gen.rng_for('%s/%s' % (args.seed, name)), args.trials, span)
        mse = float(np.mean(errors ** 2)) if len(errors) else math.nan
        ratio_db = 10 * math.log10(mse / bound) if mse > 0 else math.nan
        wild = np.abs(errors) > 0.5 / (LAGS + 1)
        inside = float(np.mean(errors[~wild] ** 2)) if (~wild).any() else math.nan
        inside_db = 10 * math.log10(inside / bound) if inside > 0 else math.nan
        print('offsets over %.2f of +/-1/(T(N+1)): %d trials, RMS error %.3e, %.2f dB above the MCRB, '
              '%d outliers (%.2f dB without them)'
              % (span, args.trials, math.sqrt(mse), ratio_db, int(wild.sum()), inside_db))
        # a figure that cannot be computed (no trial, or a NaN error) fails, as one above the limit does
        if span == 0.8 and not (len(errors) and math.isfinite(ratio_db) and ratio_db <= LIMIT_DB):
            status = 1
    print('%s: frequency target (%.1f dB) in %.0f s' % ('PASS' if status == 0 else 'FAIL', LIMIT_DB, time.time() - start))
    return status


if __name__ == '__main__':
    sys.exit(main())
