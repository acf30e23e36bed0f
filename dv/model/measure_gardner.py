#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dbd_model import det  # noqa: E402

AMPLITUDES = (2000, 4000, 8000, 16000)   # rms symbol magnitude at the matched filter, LSB
ROLLOFFS = (0.20, 0.25, 0.35)
START_ERROR = 0.3                        # samples
SYMBOLS = 1500
L0 = 64
SETTLED = 400                            # symbols before the error is measured
MEAN_LIMIT = 0.03
JITTER_LIMIT = 0.06
SEED = 'gardner_gain_rule'


def raised_cosine(t, rolloff):
    t = np.asarray(t, float)
    edge = np.abs(1 - (2 * rolloff * t) ** 2) < 1e-9
    safe = np.where(edge, 1.0, 1 - (2 * rolloff * t) ** 2)
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * rolloff)), np.sinc(t) * np.cos(np.pi * rolloff * t) / safe)


def timing_error(rng, amplitude, loop, rolloff, modulation):
    """Mean and rms of the loop's position against the true symbol centres, after it has settled."""
    if modulation == 'QPSK':
        symbols = (rng.choice([-1, 1], SYMBOLS) + 1j * rng.choice([-1, 1], SYMBOLS)) / np.sqrt(2)
    else:
        symbols = np.exp(2j * np.pi * rng.integers(0, 8, SYMBOLS) / 8)

    # 2 samples per symbol, symbol k centred on sample 2 (k + 10) + START_ERROR
    n = np.arange(2 * SYMBOLS + 40)
    samples = np.zeros(len(n), complex)
    for k in range(SYMBOLS):
        t = n / 2 - (k + 10) - START_ERROR / 2
        near = np.abs(t) < 12
        samples[near] += amplitude * symbols[k] * raised_cosine(t[near], rolloff)

    track = det.Track(np.round(samples.real).astype(np.int64), np.round(samples.imag).astype(np.int64),
                      20 << 16, L0, loop)
    for _ in range(SYMBOLS - 20):
        track.next()
    positions = np.array(track.positions, float) / 65536 - 2 * np.arange(len(track.positions)) - 20
    error = positions[SETTLED:] - START_ERROR
    return float(np.mean(error)), float(np.std(error))


def main():
    rng = np.random.default_rng(sum(SEED.encode()))
    failed = 0
    print('Gardner loop of the model, noise-free bursts started %.1f sample off, kp = round(2 log2 A) - 19, '
          'ki = kp + 6' % START_ERROR)
    print('%-6s %6s %6s %3s %3s %8s %8s  %s' % ('mod', 'rolloff', 'A', 'kp', 'ki', 'mean', 'jitter', 'result'))
    for modulation in ('QPSK', '8PSK'):
        for rolloff in ROLLOFFS:
            for amplitude in AMPLITUDES:
                kp = int(round(2 * np.log2(amplitude))) - 19
                ki = kp + 6
                mean, jitter = timing_error(rng, amplitude, (ki << 4) | kp, rolloff, modulation)
                good = abs(mean) <= MEAN_LIMIT and jitter <= JITTER_LIMIT
                failed += not good
                print('%-6s %6.2f %6d %3d %3d %+8.3f %8.3f  %s' % (modulation, rolloff, amplitude, kp, ki, mean, jitter,
                                                                  'pass' if good else 'FAIL'))
    if failed:
        print('FAIL measure_gardner: %d points outside %.2f sample mean or %.2f sample jitter'
              % (failed, MEAN_LIMIT, JITTER_LIMIT))
        sys.exit(1)
    print('PASS measure_gardner: every point within %.2f sample mean and %.2f sample jitter' % (MEAN_LIMIT, JITTER_LIMIT))


if __name__ == '__main__':
    main()
