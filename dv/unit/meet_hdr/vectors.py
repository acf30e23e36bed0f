import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from dbd_model import codes, fx, gen, hdr, symbols  # noqa: E402

CAR = 3
VNO = 2
MODCOD = 5
OLD = (1 << 16) | (1 << 2) | 0                  # QPSK, code 1
NEW = (1 << 16) | (77 << 6) | (2 << 2) | 1      # 8PSK, code 2


def hx(value, bits):
    return fx.hexw(value, bits)


def build(seed_name):
    """One clean header of MODCOD 5, and the model's answer to it under the old and the new entry."""
    rng = gen.rng_for('meet_hdr/' + seed_name)
    slot = hdr.Slot(vno=VNO, slot=417, length=1200, mcmask=1 << MODCOD, l0=64, timing=-5123, sfn=2,
                    sftime=0x123456789AB)
    freq = -40000
    stream = symbols.burst(rng, slot.l0, (VNO << 3) | MODCOD, 0, 0, amplitude=6000.0, esno_db=25.0)
    header = [(i, q) for kind, last, i, q, _ in stream if kind == symbols.KIND_HDR]
    directory = {index: code.directory_entry() for index, code in codes.load().items() if index < 16}

    lines = ['B %x %x %s %s %s %s %s %x %s' % (CAR, VNO, hx(slot.slot, 11), hx(slot.length, 16), hx(slot.mcmask, 8),
                                             hx(slot.l0, 7), hx(slot.timing, 32), slot.sfn, hx(slot.sftime, 48)),
             'F %s' % hx(freq, 24), 'D 4', 'M %x %s %s' % (MODCOD, hx(OLD, 32), hx(NEW, 32))]
    lines += ['L %x %s' % (index, hx(entry, 33)) for index, entry in sorted(directory.items())]
    lines += ['H %s %s' % (hx(i, 16), hx(q, 16)) for i, q in header]
    for name, entry in (('O', OLD), ('N', NEW)):
        unit = hdr.Unit()
        unit.directory = [directory.get(index, 0) for index in range(16)]
        unit.dmax = 4
        unit.config_write(MODCOD, entry)
        unit.burst(CAR, slot)
        unit.estimate(CAR, freq)
        for kind, last, i, q, _ in stream:
            unit.symbol(CAR, kind, last, i, q)
        if len(unit.admissions) != 1:
            raise ValueError('the header must pass under entry %s' % name)
        car, passed, bits, mc = unit.results[0]
        a = unit.admissions[0]
        lines.append('%s %x %x %s %s %s %s %x %s %s' % (name, car, passed, hx(bits, 32), hx(mc, 17), hx(a['dir'], 33),
                                                     hx(a['timing'], 32), a['sfn'], hx(a['sftime'], 48),
                                                     hx(a['freq'], 24)))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', default='default')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    lines = build(args.seed)
    with open(os.path.join(args.out, 'meet_hdr.txt'), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    print('meet_hdr vectors %s: %d lines' % (args.seed, len(lines)))


if __name__ == '__main__':
    sys.exit(main())
