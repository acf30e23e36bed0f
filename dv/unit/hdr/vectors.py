import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from dbd_model import codes, fx, gen, hdr, symbols  # noqa: E402

DECIDE_WAIT = 640          # idle clocks that let every pending header be decided


def hx(value, bits):
    return fx.hexw(value, bits)


def modcod_table(rng, unloaded=False):
    """Eight entries: valid QPSK, 8PSK and 16APSK codes, one reserved modulation, one invalid.

    With unloaded set, entries 1 and 4 name directory entries 11 and 14, which hold no code.
    """
    table = []
    for entry in range(8):
        mod = entry % 3
        code = int(rng.integers(0, 10))
        if unloaded and entry in (1, 4):
            code = 10 + entry
        long_bit = 1 if code >= 5 else 0
        ring = int(rng.integers(64, 110))
        value = mod | (code << 2) | (ring << 6) | (long_bit << 14) | (1 << 16)
        table.append(value)
    table[6] = (table[6] & ~3) | 3
    table[7] &= ~(1 << 16)
    return table


def build(seed_name):
    rng = gen.rng_for('hdr/' + seed_name)
    unit = hdr.Unit()
    lines = ['# hdr stimulus, seed %s' % seed_name]

    # tables
    code_dict = codes.load()
    for index in range(16):
        entry = code_dict[index].directory_entry() if index in code_dict else 0
        unit.directory[index] = entry
        lines.append('L %x %s' % (index, hx(entry, 33)))
    unloaded = seed_name == 'unloaded_code'
    table = modcod_table(rng, unloaded)
    for address, value in enumerate(table):
        written = value | (1 << 15) | (int(rng.integers(0, 1 << 15)) << 17)
        err = unit.config_write(address, written)
        lines.append('T %x %s %x' % (address, hx(written, 32), int(err)))
    for address in (0, 3, 6, 7, 8, 0x3FFF):
        data, err = unit.config_read(address)
        lines.append('R %x %s %x' % (address, hx(data, 32), int(err)))
    err = unit.config_write(9, 0x1FFFF)
    lines.append('T %x %s %x' % (9, hx(0x1FFFF, 32), int(err)))
    unit.dmax = int(rng.integers(2, 6))
    lines.append('M %x' % unit.dmax)
    lines.append('A %x' % 0)

    count = {'one_carrier': 12}.get(seed_name, 48)
    carriers = 1 if seed_name == 'one_carrier' else 8
    for number in range(count):
        car = int(rng.integers(0, carriers))
        vno = int(rng.integers(0, 8))
        modcod = int(rng.integers(0, 6)) if rng.random() < 0.85 else int(rng.integers(6, 8))
        tag = vno if rng.random() < 0.85 else int(rng.integers(0, 8))
        l0 = int(rng.choice([32, 64, 96]))
        mask = int(rng.integers(0, 256)) | (1 << modcod if rng.random() < 0.9 else 0)
        entry = unit.table[modcod]
        mod = min(entry & 3, 2)
        need = l0 + 32 + hdr.PAYLOAD_SYMBOLS[(mod, (entry >> 14) & 1)]
        length = need + int(rng.integers(0, 40)) if rng.random() < 0.85 else need - int(rng.integers(1, 10))
        slot = hdr.Slot(vno=vno, slot=int(rng.integers(0, 2048)), length=length, mcmask=mask, l0=l0,
                        timing=int(rng.integers(-(1 << 20), 1 << 20)), sfn=int(rng.integers(0, 4)),
                        sftime=int(rng.integers(0, 1 << 48)))
        freq = int(rng.integers(-(1 << 23), 1 << 23))
        flips = int(rng.choice([0] * 8 + [1, 2, 3, 4, 5, 7, 9, 13]))
        esno = rng.uniform(8, 30)
        if seed_name == 'stormy_night':
            flips = int(rng.choice([0, 2, 4, 6, 7, 8, 9, 11]))
            esno = rng.uniform(-2, 8)
        stream = symbols.burst(rng, l0, (tag << 3) | modcod, 0, 0, amplitude=float(rng.choice([500, 6000, 23000])),
                               esno_db=esno, header_flips=flips)
        unit.burst(car, slot)
        unit.estimate(car, freq)
        lines.append('B %x %x %s %s %s %s %s %x %s' % (car, vno, hx(slot.slot, 11), hx(length, 16), hx(mask, 8),
                                                        hx(l0, 7), hx(slot.timing, 32), slot.sfn,
                                                        hx(slot.sftime, 48)))
        lines.append('F %x %s' % (car, hx(freq, 24)))
        for kind, last, i, q, tag_field in stream:
            if kind == symbols.KIND_PRE and rng.random() < 0.9:
                continue
            lines.append('S %x %x %x %s %s %x' % (car, kind, last, hx(i, 16), hx(q, 16), tag_field))
            unit.symbol(car, kind, last, i, q)
        if rng.random() < 0.3:
            lines.append('W %x' % int(rng.integers(1, 100)))
        if number % 8 == 7:
            # table and threshold changes only while no header is being decided
            lines.append('W %x' % DECIDE_WAIT)
            address = int(rng.integers(0, 8))
            value = modcod_table(rng, unloaded)[address]
            err = unit.config_write(address, value)
            lines.append('T %x %s %x' % (address, hx(value, 32), int(err)))
            unit.dmax = int(rng.integers(1, 8))
            lines.append('M %x' % unit.dmax)
            lines.append('A %x' % int(rng.choice([0, 1, 5, 40])))
    lines.append('W %x' % DECIDE_WAIT)
    return lines, unit


def write(seed_name, out):
    lines, unit = build(seed_name)
    with open(os.path.join(out, 'hdr_stim.txt'), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    with open(os.path.join(out, 'hdr_res.txt'), 'w') as handle:
        handle.write('# car pass bits mc\n')
        for car, passed, bits, mc in unit.results:
            handle.write('%x %x %s %s\n' % (car, passed, hx(bits, 32), hx(mc, 17)))
    with open(os.path.join(out, 'hdr_evt.txt'), 'w') as handle:
        handle.write('# vno code\n')
        for vno, code in unit.events:
            handle.write('%x %x\n' % (vno, code))
    with open(os.path.join(out, 'hdr_adm.txt'), 'w') as handle:
        handle.write('# car vno slot modcod mc dir timing sfn sftime freq\n')
        for a in unit.admissions:
            handle.write('%x %x %s %x %s %s %s %x %s %s\n' % (
                a['car'], a['vno'], hx(a['slot'], 11), a['modcod'], hx(a['mc'], 17), hx(a['dir'], 33),
                hx(a['timing'], 32), a['sfn'], hx(a['sftime'], 48), hx(a['freq'], 24)))
    return len(unit.results), len(unit.events), len(unit.admissions)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', default='default')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    results, events, admissions = write(args.seed, args.out)
    print('hdr vectors %s: %d headers, %d drops, %d admissions' % (args.seed, results, events, admissions))


if __name__ == '__main__':
    sys.exit(main())
