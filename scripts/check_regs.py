#!/usr/bin/env python3
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..'))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))

import numpy as np  # noqa: E402

from dbd_model import btp, codes, det, dmp, gen, hdr, mf, records, scen_irq  # noqa: E402
from dbd_model import scenario as top  # noqa: E402

HEADER = os.path.join(ROOT, 'sw', 'dbd_regs.h')
CC = ['cc', '-std=c99', '-Wall', '-Wextra', '-Werror', '-fsyntax-only']
GUARD = 'DBD_REGS_H'
ALL = (1 << 64) - 1

# LEFT OUT
# Header macros that the model has no reading of, so there is nothing to compare them with.
LEFT_OUT = {
    'DBD_ID': 'the model never accesses ID',
    'DBD_ID_VALUE': 'the model never accesses ID',
    'DBD_CTRL': 'the model writes CTRL as a bare 0x004 inside its scenarios and checks',
    'DBD_CTRL_AXI_STOP': 'the model tests AXI_STOP as a bare bit 0 inside its checks',
    'DBD_STATUS': 'the model never accesses STATUS',
    'DBD_STATUS_AXI_IDLE': 'the model never accesses STATUS',
    'DBD_DET_ETA_MASK': 'the model takes the threshold unmasked',
    'DBD_HDR_DMAX_MASK': 'the model takes the distance limit unmasked',
    'DBD_MF_OVF': 'the model never accesses MF_OVF',
    'DBD_CAR_OVF_COUNT': 'the model never accesses CAR_OVF_COUNT',
    'DBD_CAR_REGION_BASE_MASK': 'the model packs CAR_REGION inside configure and never unpacks it',
    'DBD_CAR_REGION_SIZE_SHIFT': 'the model packs CAR_REGION inside configure and never unpacks it',
    'DBD_CAR_REGION_SIZE_MASK': 'the model packs CAR_REGION inside configure and never unpacks it',
    'DBD_CAR_FDELAY_MASK': 'the model writes the filter delay unmasked',
    'DBD_VNO_CTRL_RESTART': 'the model tests RESTART as a bare bit 1 inside its checks',
    'DBD_VNO_QUOTA_MASK': 'the model masks the quota with a bare 0x7F inside a method',
    'DBD_VNO_QUANTUM_MASK': 'the model writes the quantum unmasked',
    'DBD_VNO_ICAP_MASK': 'the model writes the cap unmasked',
    'DBD_RING_CFG_LOG2_MASK': 'the model takes the ring fields as separate arguments',
    'DBD_RING_CFG_STRIDE_SHIFT': 'the model takes the ring fields as separate arguments',
    'DBD_RING_CFG_STRIDE_MASK': 'the model takes the ring fields as separate arguments',
    'DBD_RING_INDEX_MASK': 'the model masks ring indices with a bare 0xFFFF inside its checks',
    'DBD_PLAN_STATUS_ACTIVE': 'the model raises on a PLAN_STATUS read, because the value depends on timing',
    'DBD_PLAN_STATUS_SCAN_BANK': 'the model raises on a PLAN_STATUS read, because the value depends on timing',
    'DBD_PLAN_STATUS_SCANNING': 'the model raises on a PLAN_STATUS read, because the value depends on timing',
    'DBD_DIR_USE': 'the model only refuses writes to the fourth directory word, by a bare slot number',
    'DBD_DIR_USE_MASK': 'the model never reads DIR_USE',
    'DBD_RESET_VALUE': 'the model states it only as a bare 0 in one scenario read of DET_ETA after reset',
    'DBD_STATUS_RESET': 'the model never accesses STATUS',
    'DBD_VNO_STATUS_RESET': 'the model has no reset value of VNO_STATUS, only its idle value as a bare 1 << 9',
}

CARRIERS = (0, 1, btp.NCAR - 1)
VNOS = (0, 1, btp.NVNO - 1)


# PROBES
# Field masks come from the model's own packing and unpacking: a field is the set of bits that
# survive a write of all ones into it, or the bits whose change the model notices.

def bit_mask(kept, bits=64):
    return sum(1 << b for b in range(bits) if kept(1 << b))


def low_bit(mask):
    if mask == 0:
        raise ValueError('empty field')
    return (mask & -mask).bit_length() - 1


def contiguous(mask, lsb):
    run = 0
    while (mask >> (lsb + run)) & 1:
        run += 1
    return ((1 << run) - 1) << lsb


class ProbeCarrier:
    def __init__(self, **values):
        fields = dict(decim=0, rolloff=0, uwsel=0, l0=0, halfwidth=0, loop=0)
        fields.update(values)
        self._decim = fields.pop('decim')
        for name, value in fields.items():
            setattr(self, name, value)

    def decim(self):
        return self._decim


def car_ctrl_field(name):
    if name == 'en':
        return top.car_ctrl(ProbeCarrier(), ALL)
    return top.car_ctrl(ProbeCarrier(**{name: ALL}), 0)


def plan_stored(offset, value):
    """PLAN register of VNO 0 read back after a write of value, with both banks writable."""
    unit = btp.Btp()
    unit.access(True, btp.vno_reg(0, btp.OFS_CAP), btp.CAP_MAX)
    if offset == btp.OFS_COUNT0:
        unit.active[0] = 1
    err, _ = unit.access(True, btp.vno_reg(0, offset), value)
    if err:
        return 0
    return unit.access(False, btp.vno_reg(0, offset))[1]


def vno_enable_bits(data):
    class Plan:
        vno_en = 0

        def set_vno_enable(self, mask):
            self.vno_en = mask
    plan = Plan()
    top.vno_enable_write(plan, top.vno_reg(0, top.VNO_CTRL), data)
    return plan.vno_en


def mtx_fields():
    entry = 1 << codes.DIR_LAYERS_LSB
    code = codes.from_words(0, [ALL], entry)
    (column, shift), = code.layers[0]
    return {'shift': shift << codes.MTX_SHIFT_LSB, 'offset': (code.betas[0] - 1) << codes.MTX_OFFSET_LSB,
            'col': column << codes.MTX_COL_LSB}


def code_bits(entry_bits):
    """True when setting these MODCOD bits makes hdr consult another directory entry than 0."""
    directory = [0] + [1 << codes.DIR_LAYERS_LSB] * (codes.NCODE - 1)
    slot = hdr.Slot(vno=0, slot=0, length=1 << 20, mcmask=1, l0=0)
    entry = (1 << hdr.MC_VALID_BIT) | entry_bits
    return hdr.validate(0, 0, slot, entry, 7, directory) is None


def ring_bits(entry_bits):
    codeword = np.array([(label >> j) & 1 for j in range(4) for label in range(16)])
    plain = dmp.symbol_points(dmp.MOD_16APSK, codeword)
    return not np.allclose(dmp.symbol_points(dmp.MOD_16APSK | entry_bits, codeword), plain)


def uw_position(u, k):
    """(byte offset, bit) of symbol k of UW entry u in the model's table writes."""
    table = [[0] * gen.UW_MAX for _ in range(gen.NUW)]
    table[u][k] = 1
    (address, word), = [(a, w) for a, w in top.uw_words(table) if w]
    return 4 * address, low_bit(word)


def directory_writes(indices):
    """Byte offsets of DIR_BASE, DIR_SHAPE and DIR_EDGES of each code, from the model's configuration writes."""
    table = codes.load()
    car = gen.Carrier(index=0, rate=1e6, centre=0.0)
    sc = top.Scenario(name='regs', carriers=[car], vnos=[top.Vno(0)], modcods={}, code_indices=list(indices),
                      phases=[top.Phase(plans=[[]])])
    script = top.Script()
    uw = [[0] * gen.UW_MAX for _ in range(gen.NUW)]
    top.configure(sc, sc.phases[0], script, btp.Btp(), uw, table)
    writes = [(int(f[1], 16), int(f[2], 16)) for f in (line.split() for line in script.lines)
              if f[0] == 'W' and int(f[1], 16) >> 16 == 5]
    found = {}
    position = 0
    for index in indices:
        code = table[index]
        position += code.edges
        words = default_directory(table, index)
        given = writes[position:position + 3]
        position += 3
        if len(set(words)) != 3 or sorted(d for _, d in given) != sorted(words):
            raise ValueError('code %d: directory writes %s do not hold %s' % (index, given, words))
        found[index] = [next(a for a, d in given if d == word) - top.region(5, 0) for word in words]
    return found


def default_directory(table, index):
    """DIR_BASE, DIR_SHAPE and DIR_EDGES words as the back end builds them, without a whole back end."""
    holder = type('Holder', (), {'codes': table})()
    return top.BackEnd.default_directory(holder, index)


def shape_fields():
    class Code:
        def __init__(self, layers, cols, kcols):
            self.base, self.edges = 0, 0
            self.layers, self.cols, self.kcols = [[]] * layers, cols, kcols
    lsbs = {}
    for name, values in (('layers', (1, 0, 0)), ('cols', (0, 1, 0)), ('kcols', (0, 0, 1))):
        lsbs[name] = low_bit(default_directory({0: Code(*values)}, 0)[1])
    return {name: contiguous(top.DIR_FIELD_MASKS[1], lsb) for name, lsb in lsbs.items()}


def field(name, mask):
    return {name + '_MASK': mask, name + '_SHIFT': low_bit(mask)}


# THE MODEL'S REGISTER MAP

def model_map():
    m = {}

    for number, name in enumerate(('REGS', 'MF_CAL', 'BTP_PLAN', 'DET_UW', 'HDR_MODCOD', 'LDPC')):
        m['DBD_REGION_' + name] = top.region(number, 0)

    # global
    m['DBD_DET_ETA'] = top.REG_DET_ETA
    m['DBD_HDR_DMAX'] = top.REG_HDR_DMAX
    m['DBD_IRQ'] = scen_irq.IRQ_REG

    # carriers
    m['DBD_CAR'] = {(c,): top.car_reg(c, 0) for c in CARRIERS}
    for name in ('CTRL', 'NCO', 'MFSTEP', 'CPS', 'DUEOFS', 'REGION', 'FDELAY'):
        offset = getattr(top, 'CAR_' + name)
        m['DBD_CAR_' + name] = {(c,): top.car_reg(c, offset) for c in CARRIERS}
    m['DBD_CAR_CTRL_EN'] = car_ctrl_field('en')
    for name in ('decim', 'rolloff', 'uwsel', 'l0', 'loop'):
        m.update(field('DBD_CAR_CTRL_' + name.upper(), car_ctrl_field(name)))
    m.update(field('DBD_CAR_CTRL_WIN', car_ctrl_field('halfwidth')))
    probe = btp.Btp()
    probe.set_carrier(0, 1, ALL, ALL)
    m['DBD_CAR_CPS_MASK'] = probe.cps[0]
    m['DBD_CAR_DUEOFS_MASK'] = probe.dueofs[0]

    # VNOs
    m['DBD_VNO'] = {(v,): top.vno_reg(v, 0) for v in VNOS}
    for name in ('VNO_CTRL', 'VNO_STATUS', 'VNO_IRQ_MASK', 'VNO_QUOTA', 'VNO_QUANTUM', 'VNO_ICAP',
                 'RING_BASE', 'RING_CFG', 'RING_PROD', 'RING_CONS', 'VNO_PAGES'):
        offset = getattr(top, name)
        m['DBD_' + name] = {(v,): top.vno_reg(v, offset) for v in VNOS}
    m['DBD_VNO_CTRL_EN'] = bit_mask(lambda data: vno_enable_bits(data) & 1)
    for name in ('RECORD', 'BUS_ERROR', 'DROP', 'HALTED', 'DRAINED'):
        m['DBD_VNO_STATUS_' + name] = getattr(scen_irq, name)
    m['DBD_RING_BASE_MASK'] = records.ring_address(0xFFFFFFFF, 0, 0, 0)

    # statistics
    m['DBD_STAT'] = {(v, k): top.stat_reg(v, k) for v in VNOS for k in (0, 1, records.NSTAT - 1)}
    events = dict(WINDOW=records.EVT_WINDOW, DETECT=records.EVT_DETECT, RECORD=records.EVT_RECORD,
                  CRC_FAIL=records.EVT_CRC_FAIL, DEC_CLOCKS=records.EVT_DEC_CLOCKS, DEC_ITERS=records.EVT_DEC_ITERS,
                  OUT_OF_ORDER=records.EVT_OUT_OF_ORDER)
    drops = dict(NO_DETECT='no_detect', PLAN_CONFLICT='plan_conflict', CAR_DISABLED='carrier_disabled',
                 OVERRUN='overrun', HDR_ERROR='header_error', HDR_MISMATCH='header_mismatch', QUOTA='quota',
                 FLUSHED='flushed', BUS_ERROR='bus_error')
    if sorted(drops.values()) != sorted(records.DROP_REASONS):
        raise ValueError('the model has the drop reasons %s' % ', '.join(records.DROP_REASONS))
    events.update({name: records.EVT_DROP[reason] for name, reason in drops.items()})
    for name, k in events.items():
        m['DBD_STAT_' + name] = k

    # mf calendar
    calendar = top.region(1, 0)
    m['DBD_CAL_ENTRIES'] = mf.CALENDAR
    m['DBD_CAL_ENTRY'] = {(e,): top.region(1, e) - calendar for e in (0, 1, mf.CALENDAR - 1)}
    enable = max(mf.build_calendar({0: 2}))
    m['DBD_CAL_ENTRY_EN'] = enable
    m['DBD_CAL_ENTRY_CAR_MASK'] = 0
    for c in range(mf.NCAR):
        m['DBD_CAL_ENTRY_CAR_MASK'] |= max(mf.build_calendar({c: 2})) & ~enable

    # burst time plan
    plan = top.region(2, 0)
    entries = (0, 1, btp.PLAN_DEPTH - 1)
    m['DBD_PLAN_ENTRIES'] = btp.PLAN_DEPTH
    m['DBD_PLAN_LO'] = {(e,): top.region(2, btp.plan_lo(e)) - plan for e in entries}
    m['DBD_PLAN_HI'] = {(e,): top.region(2, btp.plan_hi(e)) - plan for e in entries}
    m['DBD_PLAN_VNO'] = {(v,): top.region(2, btp.vno_reg(v, 0)) - plan for v in VNOS}
    for name in ('BASE', 'CAP', 'CTRL', 'STATUS', 'COUNT0', 'COUNT1'):
        offset = getattr(btp, 'OFS_' + name)
        m['DBD_PLAN_' + name] = {(v,): top.region(2, btp.vno_reg(v, offset)) - plan for v in VNOS}
    m['DBD_PLAN_BASE_MASK'] = bit_mask(lambda value: plan_stored(btp.OFS_BASE, value), 32)
    m['DBD_PLAN_CAP_MASK'] = bit_mask(lambda value: plan_stored(btp.OFS_CAP, value), 32)
    m['DBD_PLAN_CAP_MAX'] = btp.CAP_MAX
    m['DBD_PLAN_CTRL_SWAP'] = bit_mask(lambda value: plan_stored(btp.OFS_CTRL, value), 32)
    counts = [bit_mask(lambda value: plan_stored(offset, value), 32) for offset in (btp.OFS_COUNT0, btp.OFS_COUNT1)]
    if counts[0] != counts[1]:
        raise ValueError('the model keeps %x of PLAN_COUNT0 and %x of PLAN_COUNT1' % tuple(counts))
    m['DBD_PLAN_COUNT_MASK'] = counts[0]
    m['DBD_PLAN_ENTRY_START_MASK'] = btp.entry_word(0, ALL, 0, 0)
    m.update(field('DBD_PLAN_ENTRY_LEN', btp.entry_word(0, 0, ALL, 0)))
    m.update(field('DBD_PLAN_ENTRY_MCMASK', btp.entry_word(0, 0, 0, ALL)))
    m.update(field('DBD_PLAN_ENTRY_CAR', btp.entry_word(ALL, 0, 0, 0)))

    # UW table
    words = top.uw_words([[0] * gen.UW_MAX for _ in range(gen.NUW)])
    m['DBD_UW_ENTRIES'] = gen.NUW
    m['DBD_UW_WORDS'] = len(words) // gen.NUW
    m['DBD_UW'] = {(u, w): uw_position(u, 16 * w)[0] for u in range(gen.NUW) for w in (0, 1, len(words) // gen.NUW - 1)}
    m['DBD_UW_SYMBOL'] = {(u, k): uw_position(u, k)[0] for u in (0, gen.NUW - 1) for k in (0, 15, 16, gen.UW_MAX - 1)}
    m['DBD_UW_SYMBOL_SHIFT'] = {(k,): uw_position(0, k)[1] for k in (0, 1, 15, 16, gen.UW_MAX - 1)}
    m['DBD_UW_SYMBOL_MASK'] = (1 << (uw_position(0, 1)[1] - uw_position(0, 0)[1])) - 1

    # MODCOD table
    m['DBD_MODCOD_ENTRIES'] = len(hdr.Unit().table)
    m['DBD_MODCOD'] = {(e,): top.region(4, e) - top.region(4, 0) for e in (0, 1, len(hdr.Unit().table) - 1)}
    m['DBD_MODCOD_MOD_MASK'] = bit_mask(lambda bits: dmp.modulation(bits) != 0) << det.MC_MOD_LSB
    for name in ('QPSK', '8PSK', '16APSK'):
        m['DBD_MODCOD_MOD_' + name] = getattr(dmp, 'MOD_' + name)
    m.update(field('DBD_MODCOD_CODE', bit_mask(code_bits)))
    m.update(field('DBD_MODCOD_RING', bit_mask(lambda bits: not bits & 3 and ring_bits(bits), 32)))
    m['DBD_MODCOD_LONG'] = 1 << det.MC_LONG_BIT
    m['DBD_MODCOD_VALID'] = 1 << hdr.MC_VALID_BIT

    # LDPC matrix
    m['DBD_LDPC_MTX_DEPTH'] = codes.MTX_DEPTH
    m['DBD_LDPC_MTX'] = {(a,): top.region(5, a) - top.region(5, 0) for a in (0, 1, codes.MTX_DEPTH - 1)}
    matrix = mtx_fields()
    m['DBD_LDPC_MTX_SHIFT_MASK'] = matrix['shift']
    m.update(field('DBD_LDPC_MTX_OFFSET', matrix['offset']))
    m.update(field('DBD_LDPC_MTX_COL', matrix['col']))
    m['DBD_LDPC_MTX_EOL'] = 1 << codes.MTX_EOL_BIT

    # code directory
    indices = (0, max(codes.load()))
    offsets = directory_writes(indices)
    m['DBD_DIR_ENTRIES'] = codes.NCODE
    m['DBD_DIR'] = {(e,): offsets[e][0] for e in indices}
    for slot, name in enumerate(('BASE', 'SHAPE', 'EDGES')):
        m['DBD_DIR_' + name] = {(e,): offsets[e][slot] for e in indices}
    m['DBD_DIR_BASE_MASK'] = top.DIR_FIELD_MASKS[0]
    m['DBD_DIR_EDGES_MASK'] = top.DIR_FIELD_MASKS[2]
    shape = shape_fields()
    m['DBD_DIR_SHAPE_LAYERS_MASK'] = shape['layers']
    m.update(field('DBD_DIR_SHAPE_COLS', shape['cols']))
    m.update(field('DBD_DIR_SHAPE_KCOLS', shape['kcols']))
    return m


# THE HEADER'S MACROS

def header_macros(path):
    """{name: parameter list or None}, and the lines that are neither a definition nor the guard."""
    text = re.sub(r'/\*.*?\*/', ' ', open(path).read(), flags=re.S)
    macros, unparsed = {}, []
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if not line or line in ('#ifndef ' + GUARD, '#define ' + GUARD, '#endif'):
            continue
        match = re.fullmatch(r'#define\s+(\w+)(\(([\w\s,]*)\))?\s+(\S.*)', line)
        if not match or line.endswith('\\') or '//' in line or match.group(1) in macros:
            unparsed.append((number, line))
            continue
        params = None if match.group(2) is None else [p.strip() for p in match.group(3).split(',')]
        macros[match.group(1)] = params
    return macros, unparsed


def main():
    failures = []

    # header alone
    result = subprocess.run(CC + ['-x', 'c', HEADER], capture_output=True, text=True)
    if result.returncode:
        failures.append('the header does not compile:\n' + result.stdout + result.stderr)

    macros, unparsed = header_macros(HEADER)
    failures += ['line %d not parsed: %s' % item for item in unparsed]
    expected = model_map()

    for name in sorted(set(expected) & set(LEFT_OUT)):
        failures.append('%s is both compared and left out' % name)
    for name in sorted(set(LEFT_OUT) - set(macros)):
        failures.append('%s is left out but not in the header' % name)
    for name in sorted(set(expected) - set(macros)):
        failures.append('%s is in the model map but not in the header' % name)
    for name in sorted(set(macros) - set(expected) - set(LEFT_OUT)):
        failures.append('%s has no model value and no reason to be left out' % name)

    # one static assertion per value, each on its own line
    checks = []
    for name in sorted(set(expected) & set(macros)):
        value, params = expected[name], macros[name]
        cases = {None: value} if not isinstance(value, dict) else value
        for args, want in sorted(cases.items(), key=lambda item: item[0] or ()):
            if (args is None) != (params is None) or (args is not None and len(args) != len(params)):
                failures.append('%s takes %s in the header and %s in the model' % (
                    name, params, None if args is None else len(args)))
                break
            use = name if args is None else '%s(%s)' % (name, ', '.join(str(a) for a in args))
            checks.append((use, want))
    source = ['#include "dbd_regs.h"']
    for number, (use, want) in enumerate(checks):
        source.append('typedef char check_%d[((unsigned long long)(%s) == 0x%xull) ? 1 : -1];' % (number, use, want))
    with tempfile.TemporaryDirectory() as folder:
        unit = os.path.join(folder, 'regs_check.c')
        with open(unit, 'w') as handle:
            handle.write('\n'.join(source) + '\n')
        result = subprocess.run(CC + ['-I', os.path.dirname(HEADER), unit], capture_output=True, text=True)
    lines = {number + 2: check for number, check in enumerate(checks)}
    errors = {}
    for number, message in re.findall(r'regs_check\.c:(\d+):\d+: error: (.*)', result.stderr):
        errors.setdefault(int(number), []).append(message)
    wrong = sorted(errors)
    for number in wrong:
        if number not in lines:
            failures.append('compiler error outside the comparisons at line %d: %s' % (number, errors[number][0]))
            continue
        use, want = lines[number]
        if all(re.search(r'negative', message) for message in errors[number]):
            failures.append('%s differs from the model value 0x%x' % (use, want))
        else:
            failures.append('%s does not compile: %s' % (use, errors[number][0]))
    if result.returncode and not wrong:
        failures.append('the comparison does not compile:\n' + result.stdout + result.stderr)
    if not result.returncode and wrong:
        failures.append('the compiler reported errors but passed')

    for failure in failures:
        print(failure)
    if failures or not checks:
        print('FAIL regs: %d %s in %s' % (len(failures), 'finding' if len(failures) == 1 else 'findings',
                                          os.path.relpath(HEADER, ROOT)))
        return 1
    print('PASS regs: %d values of %d macros agree with the model, %d left out with a reason' % (
        len(checks), len(set(expected) & set(macros)), len(LEFT_OUT)))
    return 0


if __name__ == '__main__':
    sys.exit(main())
