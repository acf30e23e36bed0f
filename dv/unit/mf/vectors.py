import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from dbd_model import fx, gen, mf  # noqa: E402

OPT_CLOCKS = 128
SETTLE = 400
PAUSE = 600  # input pause in which a late carrier gets its calendar entries


class Stream:
    """One carrier as seen at the mf input: D, Farrow step and roll-off of a symbol rate."""

    def __init__(self, carrier, rate, rolloff, amplitude, calendar=True, step=None):
        self.carrier = carrier
        self.rate = rate
        self.rolloff = rolloff
        self.amplitude = amplitude
        self.calendar = calendar
        shape = gen.Carrier(index=carrier, rate=rate, centre=0.0)
        self.decim = shape.decim()
        self.nominal_step = shape.mfstep()
        self.step = self.nominal_step if step is None else step
        self.period = 1 << self.decim

    def entries(self):
        """Calendar entries for the output rate that the step in use gives."""
        if self.step == self.nominal_step:
            return mf.entries_needed(self.rate)
        outputs = 80e6 / self.period * mf.STEP_ONE / mf.clamp_step(self.step)
        return int(np.ceil(mf.CALENDAR * outputs / 80e6)) + 1


def waveform(rng, stream, count):
    """Shaped QPSK at the ddc output rate with a small residual frequency."""
    sps = gen.FS / stream.period / stream.rate
    symbols = int(count / sps) + 40
    values = gen.constellation.qpsk_point(rng.integers(0, 4, symbols))
    times = (np.arange(symbols) - 20) * sps * stream.period
    base = gen.shape(values, times, stream.rate, gen.ROLLOFF[min(stream.rolloff, 2)], 0,
                     count * stream.period, span=8)[::stream.period]
    base *= np.exp(2j * np.pi * rng.uniform(-0.01, 0.01) * np.arange(count))
    noise = rng.normal(0, 0.03 * stream.amplitude, (2, count))
    x = stream.amplitude * base + noise[0] + 1j * noise[1]
    return fx.sat(np.floor(x.real + 0.5), 16), fx.sat(np.floor(x.imag + 0.5), 16)


def profile(seed_name, rng):
    """Streams, clocks and enable changes (clock, carrier, on) of a named case."""
    if seed_name == 'mixed_rates':
        streams = [Stream(0, 16e6, 1, 9000), Stream(1, 0.25e6, 0, 9000), Stream(3, 3e6, 2, 9000),
                   Stream(4, 1e6, 3, 9000), Stream(6, 2e6, 1, 9000)]
        clocks, toggles = 60000, []
    elif seed_name == 'full_scale':
        streams = [Stream(0, 8e6, 0, 30000), Stream(2, 3e6, 2, 26000), Stream(5, 16e6, 1, 32767)]
        clocks, toggles = 30000, []
    elif seed_name == 'epochs':
        streams = [Stream(0, 6e6, 1, 8000), Stream(1, 1e6, 0, 8000), Stream(2, 12e6, 2, 8000),
                   Stream(7, 0.5e6, 1, 8000, calendar=False)]
        clocks = 40000
        toggles = [(9000, 0, 0), (9001, 0, 1), (15000, 2, 0), (15500, 2, 1), (26000, 1, 0), (29000, 1, 1),
                   (30000, 7, 0), (31000, 7, 1)]
    elif seed_name == 'overflow_at_strobe':
        # carrier 5 has no calendar entry at the start of each epoch, see overflow_plan
        streams = [Stream(2, 1e6, 1, 9000), Stream(5, 2e6, 0, 9000), Stream(6, 4e6, 2, 9000)]
        clocks = 12000
        toggles = [(SETTLE + 6000, 5, 0), (SETTLE + 6100, 5, 1)]
    elif seed_name == 'back_to_back':
        # carrier 0 holds two of every three entries, see adjacent_calendar
        streams = [Stream(0, 16e6, 1, 9000), Stream(3, 3e6, 2, 9000), Stream(5, 1e6, 0, 9000)]
        clocks = 20000
        toggles = [(SETTLE + 9000, 0, 0), (SETTLE + 9037, 0, 1)]
    elif seed_name == 'illegal_steps':
        # steps outside 1.0 to 2.0 run as the nearer limit, next to a carrier with a legal step
        streams = [Stream(0, 1e6, 1, 9000, step=0x2000_0000), Stream(2, 3e6, 2, 9000, step=0xC000_0000),
                   Stream(4, 0.5e6, 0, 9000, step=0), Stream(5, 2e6, 3, 9000, step=0xFFFF_FFFF),
                   Stream(7, 1e6, 0, 9000)]
        clocks = 30000
        toggles = [(14000, 4, 0), (14200, 4, 1)]
    else:
        count = int(rng.integers(2, 6))
        streams = []
        total = 0
        for c in sorted(rng.choice(8, count, replace=False)):
            rate = float(rng.choice([0.25e6, 0.5e6, 1e6, 3e6, 5e6, 8e6, 16e6]))
            if total + mf.entries_needed(rate) > 60:
                rate = 0.25e6
            total += mf.entries_needed(rate)
            streams.append(Stream(int(c), rate, int(rng.integers(0, 4)), float(rng.uniform(2000, 16000))))
        clocks = 30000
        c = streams[-1].carrier
        toggles = [(clocks // 2, c, 0), (clocks // 2 + int(rng.integers(1, 300)), c, 1)]
    return streams, clocks, toggles


def build(seed_name):
    rng = gen.rng_for('mf/' + seed_name)
    streams, clocks, toggles = profile(seed_name, rng)
    needs = {s.carrier: s.entries() for s in streams if s.calendar}
    calendar = adjacent_calendar() if seed_name == 'back_to_back' else mf.build_calendar(needs)

    # input arrival clocks with jitter of a few clocks, at most one sample per 2 clocks
    arrivals = {}
    for s in streams:
        count = clocks // s.period
        base = np.arange(count) * s.period + int(rng.integers(0, s.period)) + SETTLE
        jitter = rng.integers(0, max(1, min(s.period // 2, 4)), count) if s.period > 2 else np.zeros(count, int)
        times = base + jitter
        times = times[times < SETTLE + clocks]
        arrivals[s.carrier] = (times, *waveform(rng, s, len(times)))

    strobe_clocks = sorted(set(int(t) for t in rng.integers(SETTLE, SETTLE + clocks, 6)))
    plan = {'calendar': list(calendar), 'writes': {}, 'late': {}}
    if seed_name == 'overflow_at_strobe':
        strobe_clocks = overflow_plan(5, calendar, arrivals, toggles, plan)
    return streams, plan, arrivals, toggles, strobe_clocks, SETTLE + clocks


def adjacent_calendar():
    """Carrier 0 in two adjacent entries of every three, so it is often due in consecutive
    clocks, and carriers 3 and 5 in turn in the third."""
    words = []
    for entry in range(mf.CALENDAR):
        if entry % 3 != 2:
            words.append(8 | 0)
        else:
            words.append(8 | (3 if (entry // 3) % 2 == 0 else 5))
    return words


def overflow_plan(car, calendar, arrivals, toggles, plan):
    """Start each epoch of car with no calendar entry, so its FIFO fills and overflows.

    In the first epoch strobes fall on the first and fourth dropped samples, so two marks are
    held and the newer one must reach the next accepted sample. In the second epoch a strobe
    falls on a dropped sample and another in the pause, so the first accepted sample has its
    own, newer mark. The carrier's entries are written back at the start of a pause of its
    input, and it drains well before its next sample."""
    entries = [e for e, word in enumerate(calendar) if word == (8 | car)]
    for e in entries:
        plan['calendar'][e] = 0
    off, on = [(t, c, en) for t, c, en in toggles if c == car]
    starts = [SETTLE, on[0]]
    times, i, q = arrivals[car]
    strobes = []
    for number, start in enumerate(starts):
        after = times[times >= start]
        if number == 0:
            strobes += [int(after[mf.FIFO_DEPTH]), int(after[mf.FIFO_DEPTH + 3])]
            calendar_on = int(after[mf.FIFO_DEPTH + 7]) + 4
        else:
            strobes.append(int(after[mf.FIFO_DEPTH + 1]))
            calendar_on = int(after[mf.FIFO_DEPTH + 4]) + 4
            strobes.append(calendar_on + PAUSE // 2)
        plan['late'].setdefault(car, {})[number] = calendar_on
        plan['writes'].setdefault(calendar_on, []).extend((e, 8 | car) for e in entries)
        keep = (times <= calendar_on) | (times >= calendar_on + PAUSE)
        times, i, q = times[keep], i[keep], q[keep]
    plan['writes'].setdefault(off[0], []).extend((e, 0) for e in entries)
    arrivals[car] = (times, i, q)
    return sorted(strobes + [SETTLE + 100])


def write(seed_name, out):
    streams, plan, arrivals, toggles, strobe_clocks, end = build(seed_name)
    calendar = plan['calendar']
    by_carrier = {s.carrier: s for s in streams}

    # per clock inputs: carrier -> (i, q, sf, sfn)
    inputs = {}
    strobe_number = 0
    for t in strobe_clocks:
        strobe_number = (strobe_number + 1) & 3
        for c, (times, _, _) in arrivals.items():
            later = np.flatnonzero(times >= t)
            if len(later):
                inputs.setdefault(int(times[later[0]]), {}).setdefault(c, {})['sf'] = strobe_number
    for c, (times, i, q) in arrivals.items():
        for index, t in enumerate(times):
            slot = inputs.setdefault(int(t), {}).setdefault(c, {})
            slot['iq'] = (int(i[index]), int(q[index]))
    enable_at = {t: (c, on) for t, c, on in toggles}

    # stimulus file and the model's view of each epoch
    mask = 0
    for s in streams:
        mask |= 1 << s.carrier
    epochs = {c: [] for c in by_carrier}
    current = {}

    def open_epoch(c, t):
        current[c] = {'number': len(epochs[c]), 'i': [], 'q': [], 'sf': [], 'sfn': [], 'clock': [], 'end': None,
                      'accepted': [], 'filled': 0}
        epochs[c].append(current[c])

    lines = []
    for s in streams:
        lines.append('K %x %x %08x' % (s.carrier, s.rolloff, s.step))
    for entry, word in enumerate(calendar):
        lines.append('W %04x %08x 0' % (entry, word))
    lines.append('W 0040 00000009 1')
    lines.append('R 0041 00000000 1')
    lines.append('R %04x %08x 0' % (5, calendar[5]))
    lines.append('W %04x %08x 0' % (63, 0xFFFFFFF0 | calendar[63]))
    lines.append('R %04x %08x 0' % (63, calendar[63]))
    lines.append('I %x' % SETTLE)
    lines.append('E %02x' % mask)
    for c in by_carrier:
        open_epoch(c, SETTLE)

    idle = 0
    for t in range(SETTLE, end):
        if t in plan['writes']:
            if idle:
                lines.append('I %x' % idle)
                idle = 0
            for entry, word in plan['writes'][t]:
                lines.append('W %04x %08x 0' % (entry, word))
        if t in enable_at:
            if idle:
                lines.append('I %x' % idle)
                idle = 0
            c, on = enable_at[t]
            if on:
                mask |= 1 << c
                open_epoch(c, t)
            else:
                mask &= ~(1 << c)
                current[c]['end'] = t
                current.pop(c)
            lines.append('E %02x' % mask)
        clock = inputs.get(t)
        if not clock or not any('iq' in v for v in clock.values()):
            idle += 1
            continue
        if idle:
            lines.append('I %x' % idle)
            idle = 0
        vmask = sfmask = sfn_field = 0
        values = []
        for c in sorted(clock):
            if 'iq' not in clock[c]:
                continue
            vmask |= 1 << c
            sf = clock[c].get('sf')
            if sf is not None:
                sfmask |= 1 << c
                sfn_field |= sf << (2 * c)
            values.append('%s %s' % (fx.hexw(clock[c]['iq'][0], 16), fx.hexw(clock[c]['iq'][1], 16)))
            if c in current:
                epoch = current[c]
                epoch['i'].append(clock[c]['iq'][0])
                epoch['q'].append(clock[c]['iq'][1])
                epoch['sf'].append(1 if sf is not None else 0)
                epoch['sfn'].append(sf or 0)
                epoch['clock'].append(t)
                # with no calendar entry yet the FIFO only fills
                calendar_on = plan['late'].get(c, {}).get(epoch['number'])
                kept = calendar_on is None or t > calendar_on or epoch['filled'] < mf.FIFO_DEPTH
                if calendar_on is not None and t <= calendar_on and kept:
                    epoch['filled'] += 1
                epoch['accepted'].append(kept)
        lines.append('S %02x %02x %04x %s' % (vmask, sfmask, sfn_field, ' '.join(values)))
    if idle:
        lines.append('I %x' % idle)

    with open(os.path.join(out, 'mf_stim.txt'), 'w') as stim:
        stim.write('\n'.join(lines) + '\n')

    expect = []
    total = 0
    for c, s in sorted(by_carrier.items()):
        for epoch in epochs[c]:
            if not s.calendar:
                expect.append('V %x %02x %04x' % (c, epoch['number'] & 0xFF, max(0, len(epoch['i']) - mf.FIFO_DEPTH)))
                continue
            result = mf.epoch(epoch['i'], epoch['q'], epoch['sf'], epoch['sfn'], s.step, s.rolloff,
                              accepted=epoch['accepted'])
            clocks = [t for t, kept in zip(epoch['clock'], epoch['accepted']) if kept]
            for k in range(len(result['i'])):
                newest_clock = clocks[int(result['newest'][k])]
                optional = epoch['end'] is not None and epoch['end'] - newest_clock < OPT_CLOCKS
                expect.append('O %x %02x %s %s %08x %x %x %x' % (
                    c, epoch['number'] & 0xFF, fx.hexw(result['i'][k], 16), fx.hexw(result['q'][k], 16),
                    result['count'][k], result['sf'][k], result['sfn'][k], int(optional)))
                total += 1
            dropped = len(epoch['accepted']) - sum(epoch['accepted'])
            expect.append('V %x %02x %04x' % (c, epoch['number'] & 0xFF, dropped))
    with open(os.path.join(out, 'mf_expect.txt'), 'w') as handle:
        handle.write('\n'.join(expect) + '\n')
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', default='default')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    total = write(args.seed, args.out)
    print('mf vectors %s: %d outputs' % (args.seed, total))


if __name__ == '__main__':
    main()
