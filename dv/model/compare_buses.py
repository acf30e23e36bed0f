import argparse
import os
import sys
from collections import Counter, defaultdict

from dbd_model.scenario import BUS_FIELDS

# buses in pipeline order, each with its grouping and the paragraph that decides it
BUSES = [
    ('mf', 'car', 'Datapath, Matched filter'),
    ('win', 'vno', 'Datapath, Burst time plan'),
    ('det_bst', 'car', 'Datapath, Detection and symbol timing, Acquisition engine and Burst phases'),
    ('det_sym', 'car', 'Datapath, Detection and symbol timing, Symbol timing and Burst phases'),
    ('lre_est', 'car', 'Datapath, Frequency and phase estimation'),
    ('lre_sym', 'car', 'Datapath, Frequency and phase estimation (derotator)'),
    ('hdr_res', 'car', 'Datapath, Header decoding'),
    ('hdr_adm', 'car', 'Datapath, Header decoding; Microarchitecture, Burst pipeline'),
    ('sch_adm', 'car', 'Datapath, Scheduler (admission)'),
    ('trk_seg', 'car', 'Datapath, Phase tracking and Es/N0'),
    ('trk_bend', 'car', 'Datapath, Phase tracking and Es/N0 (Es/N0 estimate)'),
    ('dmp_wr', 'burst', 'Datapath, Demapping'),
    ('dmp_end', 'burst', 'Datapath, Demapping; Microarchitecture, Scheduler, decoder and output'),
    ('dec', 'burst', 'Datapath, Scheduler (dispatch)'),
    ('done', 'burst', 'Datapath, LDPC decoder'),
    ('ldpc_wr', 'burst', 'Datapath, LDPC decoder (write-back)'),
    ('rec', 'burst', 'Interface, Descriptor rings (record metadata); Datapath, Output'),
]

# fields left out of the comparison: decoder clocks depend on LLR buffer waits, descriptors and pages
# on allocation
IGNORED = {'sch_adm': {2}, 'done': {2}, 'rec': {17, 18}}

# events on the det, hdr and sch ports; out counts records, CRC failures and bus errors itself
EVENT_NAMES = ['window', 'detect', 'no detect', 'plan conflict', 'carrier disabled', 'overrun', 'header error',
               'header mismatch', 'quota', 'flushed']


class LogError(Exception):
    pass


def read_lines(path, clocked, width):
    """Rows of a model stage file or a bus log, each line holding exactly the fields of its bus."""
    rows = []
    try:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                fields = text.split()
                if not fields or fields[0].startswith('#'):
                    continue
                if len(fields) != width + int(clocked):
                    raise LogError('%s line %d: %d fields where %d are needed' % (
                        path, number, len(fields), width + int(clocked)))
                try:
                    if clocked:
                        rows.append((int(fields[0]), [int(f, 16) for f in fields[1:]]))
                    else:
                        rows.append((None, [int(f, 16) for f in fields]))
                except ValueError:
                    raise LogError('%s line %d: unreadable: %s' % (path, number, text.strip())) from None
    except OSError as error:
        raise LogError('cannot read %s: %s' % (path, error.strerror)) from None
    return rows


def last_reset(rtl):
    rows = read_lines(os.path.join(rtl, 'reset.txt'), True, 0)
    return rows[-1][0] if rows else 0


def burst_keys(adm_rows):
    """(car, n) of every granted admission, with its descriptor and clock, in order."""
    count = Counter()
    keys = []
    for clock, fields in adm_rows:
        car, grant, desc = fields[:3]
        if grant:
            keys.append((clock, desc, (car, count[car])))
            count[car] += 1
    return keys


def key_of_desc(keys, desc, clock):
    """Burst owning a descriptor at a clock: its latest grant at or before the clock."""
    found = None
    for grant_clock, grant_desc, key in keys:
        if grant_desc == desc and (clock is None or grant_clock is None or grant_clock <= clock):
            found = key
    return found


def group(kind, rows, keys):
    groups = defaultdict(list)
    for clock, fields in rows:
        if kind == 'car':
            key = ('car', fields[0])
        elif kind == 'vno':
            key = ('vno', fields[0])
        else:
            key = ('burst', key_of_desc(keys, fields[0], clock))
        groups[key].append((clock, fields))
    return groups


def describe(key):
    kind, value = key
    if kind == 'burst':
        return 'burst %s' % ('of no admission' if value is None else 'carrier %d number %d' % value)
    return '%s %d' % (kind, value)


def strip(name, fields):
    if name == 'mf' and not fields[4]:
        fields = fields[:5]         # mf_sfn means nothing without mf_sf
    ignored = IGNORED.get(name, set())
    drop_desc = name in ('dmp_wr', 'dmp_end', 'dec', 'done', 'ldpc_wr', 'rec')
    return [f for index, f in enumerate(fields) if index not in ignored and not (drop_desc and index == 0)]


def show(name, fields):
    widths = BUS_FIELDS[name]
    text = []
    for value, width in zip(fields, widths):
        text.append('%x' % value if width <= 64 else '%0*x' % ((width + 3) // 4, value))
    return ' '.join(text)


def compare_bus(name, kind, model_rows, rtl_rows, model_keys, rtl_keys):
    expected = group(kind, model_rows, model_keys)
    seen = group(kind, rtl_rows, rtl_keys)
    problems = []
    for key in sorted(set(expected) | set(seen), key=str):
        e_list = expected.get(key, [])
        s_list = seen.get(key, [])
        for index in range(max(len(e_list), len(s_list))):
            e = e_list[index] if index < len(e_list) else None
            s = s_list[index] if index < len(s_list) else None
            if e is not None and s is not None and strip(name, e[1]) == strip(name, s[1]):
                continue
            clock = s[0] if s is not None else (s_list[-1][0] if s_list else None)
            problems.append(dict(bus=name, key=key, index=index, clock=clock,
                                 expected=None if e is None else show(name, e[1]),
                                 seen=None if s is None else show(name, s[1]),
                                 matched=index, expected_total=len(e_list), seen_total=len(s_list)))
            break
    return problems


def compare_events(model_rows, rtl_rows):
    # the model's evt.txt holds counts, as 'vno code count' lines
    expected = Counter()
    for _, (vno, code, count) in model_rows:
        if code < len(EVENT_NAMES):
            expected[(vno, code)] = count
    seen = Counter((fields[1], fields[2]) for _, fields in rtl_rows)
    problems = []
    for key in sorted(set(expected) | set(seen)):
        if expected[key] != seen[key]:
            clocks = [clock for clock, fields in rtl_rows if (fields[1], fields[2]) == key]
            problems.append(dict(bus='evt', key=('vno', key[0]), index=0, clock=clocks[0] if clocks else None,
                                 expected='%s x %d' % (EVENT_NAMES[key[1]], expected[key]),
                                 seen='%s x %d' % (EVENT_NAMES[key[1]], seen[key]),
                                 matched=0, expected_total=expected[key], seen_total=seen[key]))
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--model', required=True, help='stage outputs written by scenario --stages')
    parser.add_argument('--rtl', required=True, help='bus logs written by the monitor (+buses=)')
    parser.add_argument('--scenario', default='?')
    parser.add_argument('--cases', help='append the first departure as a case to this file')
    args = parser.parse_args()

    # The model writes every stage file, even an empty one, so a missing file fails instead of
    # passing as a stage with no transfer.
    model = {}
    rtl = {}
    try:
        start = last_reset(args.rtl)
        for name, widths in BUS_FIELDS.items():
            model[name] = read_lines(os.path.join(args.model, name + '.txt'), False, len(widths))
            rows = read_lines(os.path.join(args.rtl, name + '.txt'), True, len(widths))
            rtl[name] = [(clock, fields) for clock, fields in rows if clock >= start]
    except LogError as error:
        print('FAIL compare: %s' % error)
        return 1

    model_keys = burst_keys(model['sch_adm'])
    rtl_keys = burst_keys(rtl['sch_adm'])

    problems = []
    for name, kind, _ in BUSES:
        found = compare_bus(name, kind, model[name], rtl[name], model_keys, rtl_keys)
        total = len(model[name])
        status = 'ok' if not found else 'MISMATCH in %d group(s)' % len(found)
        print('%-9s model %6d  rtl %6d  %s' % (name, total, len(rtl[name]), status))
        problems.extend(found)
    event_problems = compare_events(model['evt'], rtl['evt'])
    print('%-9s %s' % ('evt', 'ok' if not event_problems else 'MISMATCH'))
    problems.extend(event_problems)

    paragraph = {name: text for name, _, text in BUSES}
    paragraph['evt'] = 'Interface, Statistics; Microarchitecture, Statistics events'
    order = [name for name, _, _ in BUSES] + ['evt']
    for p in problems:
        print('  %s %s: transfer %d (rtl clock %s), %d expected, %d seen' % (
            p['bus'], describe(p['key']), p['index'], p['clock'], p['expected_total'], p['seen_total']))
        print('    expected %s' % p['expected'])
        print('    seen     %s' % p['seen'])

    if not problems:
        print('PASS compare: every bus matches the model')
        return 0
    first = min(problems, key=lambda p: order.index(p['bus']))
    earliest = min((p for p in problems if p['clock'] is not None), key=lambda p: p['clock'], default=first)
    text = ['scenario %s' % args.scenario,
            '  bus       %s, %s, transfer %d of %d expected (%d seen)' % (
                first['bus'], describe(first['key']), first['index'], first['expected_total'], first['seen_total']),
            '  rtl clock %s' % first['clock'],
            '  expected  %s' % first['expected'],
            '  seen      %s' % first['seen'],
            '  decides   %s' % paragraph[first['bus']]]
    if earliest is not first:
        text.append('  earliest differing clock is on %s at %s' % (earliest['bus'], earliest['clock']))
    print('\n'.join(text))
    if args.cases:
        with open(args.cases, 'a') as handle:
            handle.write('\n'.join(text) + '\n\n')
    print('FAIL compare: first departure on %s' % first['bus'])
    return 1


if __name__ == '__main__':
    sys.exit(main())
