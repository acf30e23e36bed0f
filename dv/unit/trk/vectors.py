import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from dbd_model import channel, fx, gen, hdr, lre, symbols, trk  # noqa: E402


def hx(value, bits):
    return fx.hexw(value, bits)


def derotated(stream):
    """The burst as lre forwards it, after its own estimate."""
    model = lre.Stream()
    for kind, last, i, q, tag in stream:
        model.symbol(0, kind, last, int(i), int(q), tag)
    return [(kind, last, i, q, tag) for _, kind, last, i, q, tag in model.output]


def random_burst(rng, seed_name):
    l0 = int(rng.choice([32, 64, 96]))
    mod = int(rng.choice([0, 1, 2, 3]))
    mc = mod | (int(rng.integers(0, 10)) << 2) | (int(rng.integers(70, 100)) << 6) | (1 << 16)
    esno = rng.uniform(-3, 32) if seed_name != 'calm_sea' else rng.uniform(8, 25)
    amplitude = float(rng.choice([1500, 6000, 12000, 30000]))
    end_code = int(rng.choice([0, 0, 0, 0, 1, 2, 3]))
    segments = int(rng.integers(1, 7)) if end_code in (0, 1) else 0
    extra = int(rng.integers(0, 68)) if end_code == 1 else 0
    freq = rng.normal(0, 2e-4) if rng.random() < 0.7 else rng.uniform(-0.02, 0.02)
    stream = symbols.burst(rng, l0, int(rng.integers(0, 64)), mc, segments, freq=freq,
                           phase=rng.uniform(0, 2 * np.pi), amplitude=amplitude, esno_db=esno,
                           end_code=end_code, extra_pay=extra)
    if end_code == 1 and rng.random() < 0.3:
        cut = l0 + int(rng.integers(5, 32))
        stream = stream[:cut] + [stream[-1]]
    return derotated(stream), mc


# SHIP MOTION
TERMINAL_OFFSET_HZ = 3000.0
SHIP_RATES = (0.25e6, 1e6, 3e6, 16e6)
SHIP_SEEDS = ('heave_and_roll', 'pilot_wrap')
WRAP_TRIES = 400


def wraps(stream):
    header = [(s[2], s[3]) for s in stream if s[0] == symbols.KIND_HDR]
    _, bits, _ = hdr.decode([i for i, _ in header], [q for _, q in header])
    payload = [(s[2], s[3]) for s in stream if s[0] == symbols.KIND_PAY]
    return trk.half_cycle_wraps(trk.anchor_phases(header, hdr.bits_word(bits), payload))


def ship_burst(rng, seed_name):
    """A burst from a ship's terminal: its own offset, the Doppler shift and ramp of heave and roll, and the
    BUC's phase noise, as the channel model sets them at 14 GHz.

    pilot_wrap keeps only bursts in which the residual frequency error after lre carries the pilot
    phase through half a cycle, at low Es/N0 and short preambles where that error is largest.
    """
    for _ in range(WRAP_TRIES):
        rate = float(rng.choice(SHIP_RATES))
        offset = rng.uniform(-TERMINAL_OFFSET_HZ, TERMINAL_OFFSET_HZ)
        doppler, ramp = channel.ship_motion(rng)
        noise = channel.buc_phase_noise(rate)
        if seed_name == 'pilot_wrap':
            l0, esno, segments = int(rng.choice([32, 32, 64])), rng.uniform(-1, 5), int(rng.integers(4, 9))
        else:
            l0, esno, segments = int(rng.choice([32, 64, 96])), rng.uniform(3, 20), int(rng.integers(2, 9))
        mod = int(rng.choice([0, 1, 2, 3]))
        mc = mod | (int(rng.integers(0, 10)) << 2) | (int(rng.integers(70, 100)) << 6) | (1 << 16)
        amplitude = float(rng.choice([1500, 6000, 12000]))
        stream = symbols.burst(rng, l0, int(rng.integers(0, 64)), mc, segments, freq=(offset + doppler) / rate,
                               drift=ramp / rate ** 2, phase=rng.uniform(0, 2 * np.pi), amplitude=amplitude,
                               esno_db=esno, phase_noise=noise)
        stream = derotated(stream)
        if seed_name != 'pilot_wrap' or wraps(stream):
            return stream, mc, esno
    raise ValueError('no burst with a pilot phase wrap in %d tries' % WRAP_TRIES)


def emit(lines, model, car, entry, stream, mc):
    kind, last, i, q, tag = entry
    lines.append('S %x %x %x %s %s %x' % (car, kind, last, hx(i, 16), hx(q, 16), tag))
    model.symbol(car, kind, last, i, q, tag)
    if kind == symbols.KIND_HDR and last:
        header = [s for s in stream if s[0] == symbols.KIND_HDR]
        h6, bits, _ = hdr.decode([s[2] for s in header], [s[3] for s in header])
        passed = int(stream[-1][4] != 2)
        word = hdr.bits_word(bits)
        lines.append('H %x %x %s %s' % (car, passed, hx(word, 32), hx(mc, 17)))
        model.header_result(car, passed, word, mc)


# Steady stream: every carrier's region is filled with two whole segments while dmp is held off,
# then dmp is always ready and the rest follows one segment per carrier in round-robin order,
# so the reader always has a segment waiting until the first burst end.
UNIT_ENTRIES = trk.SEG_SYMS + trk.PILOT_SYMS
STEADY_SEGMENTS = 8
STEADY_WINDOW = (STEADY_SEGMENTS - 1) * 8


def steady_stream(rng):
    model = trk.Stream()
    lines = ['# trk stimulus, seed steady_stream', 'R 0']
    streams = {}
    for car in range(8):
        mc = ((car % 4) | (int(rng.integers(0, 10)) << 2) | (int(rng.integers(70, 100)) << 6) |
              (1 << 16))
        stream = symbols.burst(rng, 64, int(rng.integers(0, 64)), mc, STEADY_SEGMENTS,
                               freq=rng.normal(0, 2e-4), phase=rng.uniform(0, 2 * np.pi),
                               amplitude=6000.0, esno_db=rng.uniform(8, 25), end_code=0)
        streams[car] = (derotated(stream), mc)

    cursor = {}
    for car in range(8):
        stream, mc = streams[car]
        first_pay = next(n for n, entry in enumerate(stream) if entry[0] == symbols.KIND_PAY)
        cursor[car] = first_pay + 2 * UNIT_ENTRIES
        for entry in stream[:cursor[car]]:
            emit(lines, model, car, entry, stream, mc)
    lines.append('W %x' % 200)
    lines.append('R %x' % 100)

    while any(cursor[car] < len(streams[car][0]) for car in streams):
        for car in range(8):
            stream, mc = streams[car]
            chunk = stream[cursor[car]:cursor[car] + UNIT_ENTRIES]
            for entry in chunk:
                emit(lines, model, car, entry, stream, mc)
            cursor[car] += len(chunk)
    return lines, model


def build(seed_name):
    rng = gen.rng_for('trk/' + seed_name)
    if seed_name == 'steady_stream':
        return steady_stream(rng)
    count = {'one_carrier': 6}.get(seed_name, 28)
    carriers = 1 if seed_name == 'one_carrier' else 8
    queues = {c: [] for c in range(carriers)}
    truth = []
    for _ in range(count):
        car = int(rng.integers(0, carriers))
        if seed_name in SHIP_SEEDS:
            stream, mc, esno = ship_burst(rng, seed_name)
            queues[car].append((stream, mc))
            truth.append((car, esno, wraps(stream)))
        else:
            queues[car].append(random_burst(rng, seed_name))

    model = trk.Stream()
    lines = ['# trk stimulus, seed %s' % seed_name]
    cursor = {c: 0 for c in queues}
    while any(queues[c] for c in queues):
        car = int(rng.choice([c for c in queues if queues[c]]))
        stream, mc = queues[car][0]
        position = cursor[car]
        if stream[position][0] == symbols.KIND_PRE:
            end = position
            while stream[end][0] == symbols.KIND_PRE:
                end += 1
            chunk = range(position, end)
        else:
            chunk = range(position, min(len(stream), position + int(rng.integers(1, 40))))
        for index in chunk:
            emit(lines, model, car, stream[index], stream, mc)
        cursor[car] = chunk[-1] + 1
        if cursor[car] == len(stream):
            queues[car].pop(0)
            cursor[car] = 0
        if rng.random() < 0.05:
            lines.append('W %x' % int(rng.integers(1, 200)))
        if seed_name != 'calm_sea' and rng.random() < 0.03:
            lines.append('R %x' % int(rng.choice([100, 50, 10])))
    lines.append('R 64')
    if truth:
        report_esno(seed_name, truth, model)
    return lines, model


def report_esno(seed_name, truth, model):
    """Burst Es/N0 estimates against the channel's, in each carrier's order, and the pilot phase wraps."""
    ends = {}
    for car, _, esno in model.ends:
        ends.setdefault(car, []).append(esno / 256.0)
    errors = []
    for car, true_esno, _ in truth:
        errors.append(ends[car].pop(0) - true_esno)
    wraps = sum(1 for _, _, crossings in truth if crossings)
    print('trk %s: Es/N0 estimate bias %+.2f dB, spread %.2f dB over %d bursts; pilot phase wraps in %d bursts' % (
        seed_name, float(np.mean(errors)), float(np.std(errors)), len(errors), wraps))
    if seed_name == 'pilot_wrap' and wraps != len(truth):
        raise ValueError('pilot_wrap: %d of %d bursts wrap' % (wraps, len(truth)))


def write(seed_name, out):
    lines, model = build(seed_name)
    with open(os.path.join(out, 'trk_stim.txt'), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    with open(os.path.join(out, 'trk_seg.txt'), 'w') as handle:
        handle.write('# car first last i q mc scale\n')
        for car, first, last, i, q, mc, scale in model.segments:
            handle.write('%x %x %x %s %s %s %s\n' % (car, first, last, hx(i, 16), hx(q, 16), hx(mc, 17),
                                                     hx(scale, 16)))
    with open(os.path.join(out, 'trk_bend.txt'), 'w') as handle:
        handle.write('# car code esno\n')
        for car, code, esno in model.ends:
            handle.write('%x %x %s\n' % (car, code, hx(esno, 16)))
    rate = os.path.join(out, 'trk_rate.txt')
    if seed_name == 'steady_stream':
        with open(rate, 'w') as handle:
            handle.write('# segments clocks\n')
            handle.write('%x %x\n' % (STEADY_WINDOW, (STEADY_WINDOW - 1) * UNIT_ENTRIES))
    elif os.path.exists(rate):
        os.remove(rate)
    return len(model.segments) // 64, len(model.ends)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', default='default')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    segments, ends = write(args.seed, args.out)
    print('trk vectors %s: %d segments, %d burst ends' % (args.seed, segments, ends))


if __name__ == '__main__':
    sys.exit(main())
