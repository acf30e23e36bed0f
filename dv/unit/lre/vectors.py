import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from dbd_model import fx, gen, lre, symbols  # noqa: E402


def hx(value, bits):
    return fx.hexw(value, bits)


def random_burst(rng, seed_name, car):
    l0 = int(rng.choice([32, 48, 64, 96])) if rng.random() < 0.7 else int(rng.integers(16, 49)) * 2
    lags = l0 // 2
    span = 0.95 if seed_name == 'range_edge' else 0.8
    freq = rng.uniform(-span, span) / (lags + 1)
    amplitude = float(rng.choice([2000, 8000, 20000, 40000])) if seed_name != 'quiet' else 300.0
    esno = rng.uniform(0, 25)
    mc = int(rng.integers(0, 3)) | (int(rng.integers(64, 110)) << 6)
    segments = int(rng.integers(0, 4))
    end_code = int(rng.choice([0, 0, 0, 1, 2, 3]))
    extra = int(rng.integers(1, 60)) if end_code == 1 else 0
    if end_code in (2, 3):
        segments = 0
    return symbols.burst(rng, l0, int(rng.integers(0, 64)), mc, segments, freq=freq,
                         phase=rng.uniform(0, 2 * np.pi), amplitude=amplitude, esno_db=esno,
                         end_code=end_code, extra_pay=extra)


def special_bursts(rng):
    """A silent preamble, a full-scale one and a run at the largest offset."""
    silent = [(k, l, 0, 0, t) if k == symbols.KIND_PRE else (k, l, i, q, t)
              for k, l, i, q, t in symbols.burst(rng, 32, 5, 0, 0, esno_db=30)]
    loud = symbols.burst(rng, 96, 9, 0, 1, amplitude=46000, esno_db=30, freq=0.003)
    edge = symbols.burst(rng, 64, 17, 2 | (90 << 6), 1, freq=0.99 / 33, esno_db=30)
    return [silent, loud, edge]


def estimate_clocks(l0):
    """Estimate time from the last preamble symbol, as the specification gives it."""
    half = l0 // 2
    return sum(l0 - m0 for m0 in range(1, half + 1, 8)) + half + 83


# Preambles of the full stream: (clocks after the one before, carrier, L0). The first two go
# back to back, so both replays meet a full stream and the short preamble after them finds
# the queue at its peak, right behind the END of its own carrier's burst.
FULL_PREAMBLES = [(0, 2, 96), (0, 3, 96), (1300, 3, 32), (1200, 5, 64), (1200, 6, 48),
                  (1200, 7, 96), (1200, 2, 80), (1200, 3, 32), (1200, 4, 96), (1200, 5, 40)]
HEADER_MARGIN = 150


def full_stream(rng):
    """det sending a symbol on every clock: two carriers with long payloads fill the stream while
    the other carriers send a preamble every 1,200 clocks, each header following only once its
    estimate is surely out, so the testbench never has to wait."""
    model = lre.Stream()
    lines = ['# lre stimulus, seed full_stream']
    clock = 0
    pending = {}                  # carrier: symbols left of its burst, from the header on
    allowed = {}                  # carrier: first clock its header may go
    engine_free = 0
    credits = [0, 0]              # clock at which each preamble buffer is free again
    idle = 0

    def emit(car, symbol):
        nonlocal clock, idle
        kind, last, i, q, tag = symbol
        lines.append('%x %x %x %x %s %s %x' % (idle, car, kind, last, hx(i, 16), hx(q, 16), tag))
        model.symbol(car, kind, last, int(i), int(q), tag)
        clock += idle + 1
        idle = 0

    def preamble(car, l0, segments):
        nonlocal engine_free, idle
        stream = symbols.burst(rng, l0, int(rng.integers(0, 64)), int(rng.integers(0, 3)) | (80 << 6),
                               segments, freq=rng.uniform(-0.8, 0.8) / (l0 // 2 + 1),
                               phase=rng.uniform(0, 2 * np.pi), amplitude=8000.0, esno_db=20.0)
        credits.sort()
        idle += max(0, credits[0] - clock - idle)
        for symbol in stream[:l0]:
            emit(car, symbol)
        done = max(clock, engine_free) + estimate_clocks(l0)
        engine_free = done
        credits[0] = done + l0 + 8
        allowed[car] = done + HEADER_MARGIN
        pending[car] = list(stream[l0:])

    def next_symbol():
        nonlocal idle
        ready = [c for c in pending if pending[c] and allowed[c] <= clock + idle]
        if not ready:
            idle = min(allowed[c] for c in pending if pending[c]) - clock
            return
        car = int(rng.choice(ready))
        for _ in range(int(rng.integers(1, 6))):
            if pending[car]:
                emit(car, pending[car].pop(0))

    # long bursts on carriers 0 and 1 keep the stream full
    preamble(0, 32, 80)
    preamble(1, 32, 80)
    start = clock
    for spacing, car, l0 in FULL_PREAMBLES:
        while clock < start + spacing and any(pending.values()):
            next_symbol()
        while pending.get(car):
            next_symbol()
        start = clock
        preamble(car, l0, 2)
    while any(pending.values()):
        next_symbol()
    return lines, model


def build(seed_name):
    if seed_name == 'full_stream':
        return full_stream(gen.rng_for('lre/' + seed_name))
    rng = gen.rng_for('lre/' + seed_name)
    count = {'one_carrier': 4}.get(seed_name, 20)
    carriers = 1 if seed_name == 'one_carrier' else 8
    queues = {c: [] for c in range(carriers)}
    for index, stream in enumerate(special_bursts(rng)):
        queues[index % carriers].append(stream)
    for _ in range(count):
        queues[int(rng.integers(0, carriers))].append(random_burst(rng, seed_name, 0))

    # interleave carriers: a PRE run goes whole, other symbols one at a time
    model = lre.Stream()
    lines = ['# lre stimulus, seed %s' % seed_name]
    cursor = {c: 0 for c in queues}
    while any(queues[c] for c in queues):
        car = int(rng.choice([c for c in queues if queues[c]]))
        stream = queues[car][0]
        position = cursor[car]
        if stream[position][0] == symbols.KIND_PRE:
            run_end = position
            while stream[run_end][0] == symbols.KIND_PRE:
                run_end += 1
            chunk = range(position, run_end)
        else:
            chunk = range(position, min(len(stream), position + int(rng.integers(1, 6))))
        for n, index in enumerate(chunk):
            kind, last, i, q, tag = stream[index]
            gap = 0 if kind == symbols.KIND_PRE and n else int(rng.choice([0, 0, 0, 1, 3]))
            lines.append('%x %x %x %x %s %s %x' % (gap, car, kind, last, hx(i, 16), hx(q, 16), tag))
            model.symbol(car, kind, last, int(i), int(q), tag)
        cursor[car] = chunk[-1] + 1
        if cursor[car] == len(stream):
            queues[car].pop(0)
            cursor[car] = 0
    return lines, model


def write(seed_name, out):
    lines, model = build(seed_name)
    with open(os.path.join(out, 'lre_stim.txt'), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    with open(os.path.join(out, 'lre_est.txt'), 'w') as handle:
        handle.write('# car freq phase\n')
        for car, freq, theta in model.estimates:
            handle.write('%x %s %s\n' % (car, hx(freq, 24), hx(theta, 16)))
    with open(os.path.join(out, 'lre_out.txt'), 'w') as handle:
        handle.write('# car kind last i q tag\n')
        for car, kind, last, i, q, tag in model.output:
            handle.write('%x %x %x %s %s %x\n' % (car, kind, last, hx(i, 16), hx(q, 16), tag))
    return len(model.estimates), len(model.output)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', default='default')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    estimates, outputs = write(args.seed, args.out)
    print('lre vectors %s: %d estimates, %d output symbols' % (args.seed, estimates, outputs))


if __name__ == '__main__':
    sys.exit(main())
