"""Directed top-level scenarios of the per-VNO interrupt and of exact quota drops.

Every scenario runs one 16 Msym/s carrier, so a burst of the short QPSK code takes about 4,700 clocks and a
scenario stays short in simulated time. The testbench operations that these scenarios write into apb.txt
(the configuration script section of the top-level testbench) are:

* ``IRQALLOW m``: from now on any irq line outside m that is high fails the run, in every clock;
* ``IRQ d m``: the irq port equals d under m now;
* ``P addr d m``: poll a register until it equals d under m;
* ``WI addr d before after``: write a register, and check that the irq port still shows ``before`` in the
  clock after the write's first access clock C and shows ``after`` from C + 2 to C + 9;
* ``HOLD v``: hold the write responses of VNO v until an op releases them;
* ``SWEEP v n addr d j``: wait for the n held responses of a record of VNO v, release them and write d to addr
  (VNO_STATUS or VNO_IRQ_MASK of v) so that the write's first access clock is the clock S in which the record
  sets RECORD plus j, and check irq[v] and the status against the rules of the specification. The first SWEEP
  of a run calibrates S against the last write response and must fix it alone;
* ``SWEEPCOVER kind d init lo hi``: writes of d to VNO_STATUS (kind 0) or VNO_IRQ_MASK (kind 1) with RECORD
  equal to init before the record reached every clock from S + lo to S + hi;
* ``SWEEPE kind v n b cmp addr d j``: SWEEP for status bit b (1 BUS_ERROR, 2 DROP) set in clock S, with the
  status read after it compared on the bits of cmp. Kind 0 takes S from the n held responses of a record of
  VNO v as SWEEP does (BUS_ERROR set by an error response injected with ``BERR v 1``); kind 1 takes S as the
  ADC line of the op's own wait plus a fixed distance (a window with no burst, dropped as 'no detect' at a
  clock that the stimulus alone fixes). The first SWEEPE of each kind and bit calibrates that distance;
* ``SWEEPECOVER kind b m value init lo hi``: SWEEPE writes of bit b = value to VNO_STATUS (m 0) or
  VNO_IRQ_MASK (m 1), with bit b equal to init before the set, reached every clock from S + lo to S + hi;
* ``IRQFIX m d``: from now on the irq lines under m must equal d in every clock (0 0 ends it);
* ``BERR v n``: the next n write responses of VNO v that the memory model queues are SLVERR.

The expectations written into the script follow from the interface specification (register map, 'Requests
that meet') and the datapath note (statistics and interrupts), and each scenario's check confirms that the
model gives every burst the outcome the script assumes.
"""
from . import channel, gen, records

QPSK_SHORT = (1 << 16) | (1 << 2) | 0            # QPSK, n1536_r1_2
QPSK_LONG = (1 << 16) | (1 << 14) | (6 << 2) | 0  # QPSK, n6144_r1_2
SHORT_SYMBOLS = 940
LONG_SYMBOLS = 3380
SPACING = 1400                  # carrier symbols from one short slot to the next, 7,000 clocks
FIRST = 240                     # first slot start, so the ops before it come after those at the strobe

RECORD, BUS_ERROR, DROP = 1, 2, 4
HALTED, DRAINED = 1 << 8, 1 << 9
W1C = RECORD | BUS_ERROR | DROP
STATUS_MASK = W1C | HALTED      # DRAINED depends on bursts in reception, so most reads leave it out
IRQ_REG = 0x018


def _base():
    # imported late, because scenario.py imports this module for its table
    from . import scenario
    return scenario


def _fast_carrier():
    return gen.Carrier(index=0, rate=16e6, centre=-20e6, rolloff=1, uwsel=0, l0=64, win=16, loop=0xA5,
                       amplitude=3500.0)


def _impairment(rng):
    return channel.Impairment(esno_db=20.0, freq_hz=float(rng.uniform(-3000, 3000)),
                              phase=float(rng.uniform(0, 6.28)), timing=float(rng.uniform(-0.3, 0.3)))


# SCRIPT LINES

def _r(addr, data, mask=0xFFFFFFFF):
    return 'R %05x %08x %08x' % (addr, data & 0xFFFFFFFF, mask)


def _w(addr, data):
    return 'W %05x %08x' % (addr, data & 0xFFFFFFFF)


def _wi(addr, data, before, after):
    return 'WI %05x %08x %02x %02x' % (addr, data, before, after)


def _poll(addr, data, mask=0xFFFFFFFF):
    return 'P %05x %08x %08x' % (addr, data, mask)


def _irq(data, mask=0xFF):
    return 'IRQ %02x %02x' % (data, mask)


def _allow(mask):
    return 'IRQALLOW %02x' % mask


def _wait(clocks):
    return 'WAIT %x' % clocks


def _hold(vno):
    return 'HOLD %x' % vno


def _release(vno):
    return 'STALL %x 0' % vno


def _sweep(vno, responses, addr, data, j):
    return 'SWEEP %x %x %05x %08x %d' % (vno, responses, addr, data, j)


def _cover(kind, data, init, lo, hi):
    return 'SWEEPCOVER %x %x %x %d %d' % (kind, data, init, lo, hi)


def _sweep_event(kind, vno, responses, bit, cmp, addr, data, j):
    return 'SWEEPE %x %x %x %x %x %05x %08x %d' % (kind, vno, responses, bit, cmp, addr, data, j)


def _cover_event(kind, bit, is_mask, value, init, lo, hi):
    return 'SWEEPECOVER %x %x %x %x %x %d %d' % (kind, bit, is_mask, value, init, lo, hi)


def _fix(mask, value):
    return 'IRQFIX %02x %02x' % (mask, value)


def _berr(vno, responses):
    return 'BERR %x %x' % (vno, responses)


def _status(v):
    base = _base()
    return base.vno_reg(v, base.VNO_STATUS)


def _mask(v):
    base = _base()
    return base.vno_reg(v, base.VNO_IRQ_MASK)


def _prod(v):
    base = _base()
    return base.vno_reg(v, base.RING_PROD)


def _responses(vno_config, seq, info_bits=768):
    """Write responses of record seq: one per INCR burst (datapath note, records and bursts)."""
    address = records.ring_address(vno_config.ring_base, vno_config.ring_log2, vno_config.ring_stride, seq)
    return len(records.axi_bursts(address, records.META_BYTES + info_bits // 8))


def _statuses(vnos, expected):
    """Reads of every VNO_STATUS under STATUS_MASK, expected[v] or 0."""
    return [_r(_status(v), expected.get(v, 0), STATUS_MASK) for v in vnos]


def _expect_outcomes(name, outcomes, wanted):
    """The model gives every window the outcome that the script assumes, in plan order per VNO."""
    seen = {}
    for window, outcome in outcomes:
        seen.setdefault(window.vno, []).append((window.slot, outcome))
    for vno, expected in wanted.items():
        got = [outcome for _, outcome in sorted(seen.get(vno, []))]
        if got != expected:
            raise ValueError('%s: VNO %d outcomes %s, the script assumes %s' % (name, vno, got, expected))


# 1 AND 3: EACH LINE RAISED BY ITS OWN VNO ONLY, CLEARED BY A WRITE OF ONE

def irq_vno_lines():
    """Eight VNOs share one carrier, each with every status bit enabled in its mask. The VNOs get one record each
    in the order 5, 2, 7, 0, 3, 6, 1, 4, and VNO 3 first a burst whose header names VNO 4 (a 'header mismatch'
    drop of VNO 3). From before each record or drop only the line of its VNO may rise, checked on all eight lines
    in every clock. Once the record is written (producer index polled) or the drop counted (counter polled), the
    port and the IRQ register show that one line, and every VNO_STATUS shows RECORD or DROP for that VNO and
    nothing for the others. Then VNO_STATUS is written with 0 and with the bits that are not set, and the line
    stays high; a write of one to the set bit clears it, and the line falls in the second clock after the write's
    first access clock. A line never rises again without a new event."""
    base = _base()
    rng = gen.rng_for('irq_vno_lines/impairments')
    car = _fast_carrier()
    vnos = [base.Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_stride=3, plan_base=8 * v, plan_cap=4)
            for v in range(8)]
    order = [(5, 5), (2, 2), (7, 7), (0, 0), (3, 4), (3, 3), (6, 6), (1, 1), (4, 4)]    # (slot VNO, header VNO)
    slots, sends, ops = [], [], [(0, 0, [_allow(0)])]
    vno_list = [v.index for v in vnos]
    for k, (vno, tag) in enumerate(order):
        start = FIRST + SPACING * k
        slots.append(gen.Slot(0, vno, start, SHORT_SYMBOLS, 0x08))
        sends.append(base.Transmit(vno_tag=tag, impairment=_impairment(rng)))
        line = 1 << vno
        lines = [_allow(line)]
        if tag == vno:
            lines += [_poll(_prod(vno), 1, 0xFFFF), _wait(16), _irq(line), _r(IRQ_REG, line)]
            lines += _statuses(vno_list, {vno: RECORD})
            lines += [_wi(_status(vno), 0, line, line), _wi(_status(vno), BUS_ERROR | DROP, line, line),
                      _wi(_status(vno), RECORD, line, 0)]
        else:
            lines += [_poll(base.stat_reg(vno, records.EVT_DROP['header_mismatch']), 1), _wait(16), _irq(line),
                      _r(IRQ_REG, line)]
            lines += _statuses(vno_list, {vno: DROP})
            lines += [_wi(_status(vno), 0, line, line), _wi(_status(vno), RECORD | BUS_ERROR, line, line),
                      _wi(_status(vno), DROP, line, 0)]
        lines += [_r(_status(vno), 0, STATUS_MASK), _irq(0), _r(IRQ_REG, 0), _allow(0)]
        ops.append((0, start - 100, lines))
    phase = base.Phase(superframe_symbols=SPACING * len(order) + 400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        wanted = {}
        for vno, tag in order:
            wanted.setdefault(vno, []).append('record' if tag == vno else 'rejected')
        _expect_outcomes('irq_vno_lines', outcomes, wanted)
        if back.stats.get((3, records.EVT_DROP['header_mismatch']), 0) != 1:
            raise ValueError('irq_vno_lines: the model counts no header mismatch for VNO 3')

    return base.Scenario('irq_vno_lines', [car], vnos, {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         late_ops=ops, check=check)


# 2: THE LINE FOLLOWS THE MASK

def irq_mask():
    """VNO 1 runs with VNO_IRQ_MASK 0 and VNO 6 with 7, on one carrier.

    A record and then a 'header mismatch' drop of VNO 1 set RECORD and DROP under the clear mask, and irq[1]
    stays low in every clock while the status reads them. Mask writes then move the line: a mask of the bits
    that are not set leaves it low, a mask with a set bit raises it and a mask without one lowers it, each
    change seen first in the second clock after the write's first access clock and not in the clock before.
    Clearing a status bit that the mask enables lowers the line while another, masked, bit stays set. A record
    of VNO 6 raises its own line while VNO 1's stays low.

    Then VNO 1's write responses are held and each record is released against a mask write swept over the
    clock S in which the record sets RECORD (the 'Requests that meet' row of a VNO_IRQ_MASK write in the clock a
    status bit sets): a write of mask 1 over a clear mask from S - 2 to S + 2 and a write of mask 0 over mask 1
    from S - 1 to S + 1, with RECORD clear before. The line must follow the new mask and status from the
    second clock after the write, so it rises in clock max(C, S) + 2 for mask 1, and for mask 0 it is high from
    S + 2 to C + 1 only when S < C. S is fixed by a calibrating record first (see irq_clear_sweep for what the
    sweep reaches)."""
    base = _base()
    rng = gen.rng_for('irq_mask/impairments')
    car = _fast_carrier()
    v1 = base.Vno(1, ring_base=0x10000000, ring_stride=3, plan_base=0, plan_cap=16, irq_mask=0)
    v6 = base.Vno(6, ring_base=0x10600000, ring_stride=3, plan_base=32, plan_cap=4)
    s1, m1 = _status(1), _mask(1)
    plan = [(1, 1), (1, 4), (6, 6)]
    ops = [(0, 0, [_allow(0)])]
    # a record under mask 0
    lines = [_poll(_prod(1), 1, 0xFFFF), _wait(16), _r(s1, RECORD, STATUS_MASK), _irq(0), _r(IRQ_REG, 0),
             _wi(m1, BUS_ERROR, 0, 0), _wi(m1, DROP, 0, 0), _allow(0x02),
             _wi(m1, RECORD, 0, 0x02), _wi(m1, BUS_ERROR | DROP, 0x02, 0), _wi(m1, 7, 0, 0x02),
             _wi(m1, 0, 0x02, 0), _allow(0)]
    ops.append((0, FIRST + SPACING * 0 - 100, lines))
    # a drop under mask 0, then the line by DROP alone, and a clear of the enabled bit with RECORD masked
    lines = [_poll(base.stat_reg(1, records.EVT_DROP['header_mismatch']), 1), _wait(16),
             _r(s1, RECORD | DROP, STATUS_MASK), _irq(0), _allow(0x02),
             _wi(m1, DROP, 0, 0x02), _wi(s1, DROP, 0x02, 0), _r(s1, RECORD, STATUS_MASK),
             _wi(m1, RECORD | DROP, 0, 0x02), _wi(s1, RECORD, 0x02, 0), _r(s1, 0, STATUS_MASK), _r(IRQ_REG, 0),
             _allow(0)]
    ops.append((0, FIRST + SPACING * 1 - 100, lines))
    # VNO 6's own line, VNO 1's low
    lines = [_allow(0x40), _poll(_prod(6), 1, 0xFFFF), _wait(16), _irq(0x40), _r(IRQ_REG, 0x40),
             _wi(_status(6), RECORD, 0x40, 0), _allow(0), _hold(1)]
    ops.append((0, FIRST + SPACING * 2 - 100, lines))

    # sweeps: calibration, then mask 0 -> 1 and 1 -> 0 around S, RECORD clear before each
    sweeps = [(RECORD, None)] + [(RECORD, j) for j in (-2, -1, 0, 1, 2)] + [(0, j) for j in (-1, 0, 1)]
    seq = 1
    for k, (data, j) in enumerate(sweeps):
        plan.append((1, 1))
        start = FIRST + SPACING * (len(plan) - 1)
        n = _responses(v1, seq)
        if j is None:
            lines = [_allow(0x02), _w(m1, RECORD), _sweep(1, n, s1, RECORD, 0)]
        else:
            lines = [_w(m1, RECORD - data), _w(s1, W1C), _sweep(1, n, m1, data, j)]
        ops.append((0, start - 100, lines))
        seq += 1
    ops.append((0, FIRST + SPACING * len(plan) - 100,
                [_release(1), _cover(1, RECORD, 0, -2, 2), _cover(1, 0, 0, -1, 1), _w(m1, 0), _w(s1, W1C),
                 _allow(0)]))
    slots = [gen.Slot(0, vno, FIRST + SPACING * k, SHORT_SYMBOLS, 0x08) for k, (vno, _) in enumerate(plan)]
    sends = [base.Transmit(vno_tag=tag, impairment=_impairment(rng)) for _, tag in plan]
    phase = base.Phase(superframe_symbols=SPACING * len(plan) + 400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('irq_mask', outcomes, {1: ['record', 'rejected'] + ['record'] * len(sweeps),
                                                6: ['record']})

    return base.Scenario('irq_mask', [car], [v1, v6], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         late_ops=ops, check=check)


# 4: A CLEAR SWEPT OVER THE CLOCK OF THE SET

def irq_clear_sweep():
    """A write of one to VNO_STATUS.RECORD swept over the clock S in which a record sets RECORD, with irq[2]
    enabled for RECORD only.

    VNO 2's write responses are held by the testbench, which releases each record's responses and starts the
    clear a chosen number of clocks later, so the clear's first access clock C is placed against the last write
    response. S itself is not on a port: the testbench takes it from irq[2], which shows the status from the
    second clock after the clock of a change (datapath note, interrupts). The first record
    calibrates: RECORD clear before, the clear long after S, so irq rises in S + 2 and falls in C + 2, which fixes
    the distance L from the last write response to S. Every later record takes S as its last response plus L,
    aims the clear at S + j, and is checked against the rules (a set and a clear in one clock leave the bit
    set, irq one clock after the status): the status read after the record must hold RECORD exactly when
    C <= S, and irq[2] must rise, fall or stay as these rules give for that S and C. The sweep covers C from
    S - 3 to S + 3, once with RECORD clear before the record and once with it set, so a record completed in
    or after the clock of the clear must leave the status set, and a clear after the set must clear it.

    What it reaches: the first access clock of the clear equal to S exactly (C = S), and every clock from S - 3
    to S + 3, with RECORD clear and with RECORD set before the record; SWEEPCOVER fails the run if any of these
    fourteen is missed. Every S that irq fixes on its own (RECORD clear before, or the line dipping) must equal
    the calibrated one, so a set clock that moves fails too. In this revision L is 2 clocks.

    What it does not reach: S is never seen directly. It is the clock that irq implies under the specified
    one-clock delay from status to line, so a design whose irq lagged by another amount would shift the swept
    clocks by the same amount (the unit test meet_out w1c_at_set places the clear on the internal set
    instead). Only RECORD is swept here; irq_drop_sweep and irq_bus_error_sweep sweep DROP and BUS_ERROR. A set
    caused by a record of another VNO in the same clock is not reached, because no other VNO has traffic while
    the sweep runs."""
    base = _base()
    rng = gen.rng_for('irq_clear_sweep/impairments')
    car = _fast_carrier()
    v2 = base.Vno(2, ring_base=0x10200000, ring_stride=3, plan_base=0, plan_cap=16, irq_mask=RECORD)
    s2 = _status(2)
    # (RECORD before the record, aim j): each point with RECORD set follows a point that leaves it set (j <= 0)
    points = [(0, -3), (1, -3), (1, -2), (1, -1), (1, 0), (1, 1), (0, -2), (1, 2), (0, -1), (1, 3), (0, 0),
              (0, 1), (0, 2), (0, 3)]
    ops = [(0, 0, [_allow(0x04), _hold(2)])]
    count = len(points) + 1
    status = 0
    for k in range(count):
        start = FIRST + SPACING * k
        n = _responses(v2, k)
        if k == 0:
            lines = [_sweep(2, n, s2, RECORD, 0)]
            status = 0
        else:
            init, j = points[k - 1]
            lines = []
            if init == 0 and status:
                lines.append(_w(s2, RECORD))
            elif init == 1 and not status:
                raise ValueError('irq_clear_sweep: point %d needs RECORD set before it' % k)
            lines.append(_sweep(2, n, s2, RECORD, j))
            status = int(j <= 0)
        ops.append((0, start - 100, lines))
    ops.append((0, FIRST + SPACING * count - 100, [_release(2), _cover(0, RECORD, 0, -3, 3),
                                                 _cover(0, RECORD, 1, -3, 3)]))
    slots = [gen.Slot(0, 2, FIRST + SPACING * k, SHORT_SYMBOLS, 0x08) for k in range(count)]
    sends = [base.Transmit(impairment=_impairment(rng)) for _ in slots]
    phase = base.Phase(superframe_symbols=SPACING * count + 400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('irq_clear_sweep', outcomes, {2: ['record'] * count})
        if count >= 1 << v2.ring_log2:
            raise ValueError('irq_clear_sweep: %d records fill the ring' % count)

    return base.Scenario('irq_clear_sweep', [car], [v2], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         late_ops=ops, check=check)


# 5: BUS ERROR, HALT, RESTART

def irq_bus_error():
    """VNO 4 enables only BUS_ERROR in its mask, VNO 1 all bits. The first record of VNO 4 gets SLVERR from the
    memory model: the ring halts with RING_PROD held at 0, VNO_STATUS reads BUS_ERROR, DROP (the 'bus error'
    drop), HALTED and DRAINED, and irq[4] rises; no other line does. VNO 4's next burst is admitted and waits
    with its page while the ring is halted (DRAINED clear, RING_PROD still 0, the line still high), and a record
    of VNO 1 meanwhile raises irq[1] alone. RESTART clears HALTED, the waiting codeword is written as record 0,
    and BUS_ERROR stays set with the line high until software writes one to it; writing RECORD and DROP leaves
    the line high, writing BUS_ERROR lowers it. The next record of VNO 4 sets RECORD without raising the line."""
    base = _base()
    rng = gen.rng_for('irq_bus_error/impairments')
    car = _fast_carrier()
    v4 = base.Vno(4, ring_base=0x10400000, ring_stride=3, plan_base=0, plan_cap=4, irq_mask=BUS_ERROR)
    v1 = base.Vno(1, ring_base=0x10100000, ring_stride=3, plan_base=16, plan_cap=4)
    s4 = _status(4)
    ctrl4 = base.vno_reg(4, base.VNO_CTRL)
    pages4 = base.vno_reg(4, base.VNO_PAGES)
    plan = [4, 4, 1, 4]
    starts = [FIRST + SPACING * k for k in range(3)] + [FIRST + SPACING * 4]
    ops = [(0, 0, [_allow(0)])]
    # error on the first record
    ops.append((0, starts[0] - 100, [
        _allow(0x10), _poll(s4, HALTED, HALTED), _wait(64), _irq(0x10), _r(IRQ_REG, 0x10),
        _r(s4, BUS_ERROR | DROP | HALTED | DRAINED, STATUS_MASK | DRAINED), _r(_prod(4), 0),
        _r(base.stat_reg(4, records.EVT_DROP['bus_error']), 1), _r(base.stat_reg(4, records.EVT_RECORD), 0)]))
    # the next codeword waits with its page while the ring is halted; checked once it has long been demapped
    ops.append((0, starts[1] + SHORT_SYMBOLS + 600, [
        _r(pages4, 1, 0x7F), _r(s4, BUS_ERROR | DROP | HALTED, STATUS_MASK | DRAINED), _r(_prod(4), 0),
        _irq(0x10)]))
    # VNO 1 raises its own line meanwhile
    ops.append((0, starts[2] - 100, [
        _allow(0x12), _poll(_prod(1), 1, 0xFFFF), _wait(16), _irq(0x12), _r(IRQ_REG, 0x12),
        _r(_status(1), RECORD, STATUS_MASK), _r(s4, BUS_ERROR | DROP | HALTED, STATUS_MASK),
        _wi(_status(1), RECORD, 0x12, 0x10), _allow(0x10)]))
    # RESTART, the waiting record goes out, BUS_ERROR stays until written
    ops.append((0, starts[2] + SHORT_SYMBOLS + 600, [
        _r(pages4, 1, 0x7F), _w(ctrl4, 3), _poll(_prod(4), 1, 0xFFFF), _wait(16),
        _r(s4, RECORD | BUS_ERROR | DROP, STATUS_MASK), _irq(0x10), _r(pages4, 0, 0x7F),
        _wi(s4, RECORD | DROP, 0x10, 0x10), _wi(s4, 0, 0x10, 0x10), _wi(s4, BUS_ERROR, 0x10, 0),
        _r(s4, 0, STATUS_MASK), _allow(0)]))
    # records resume, RECORD set under a mask without it
    ops.append((0, starts[3] - 100, [
        _poll(_prod(4), 2, 0xFFFF), _wait(16), _r(s4, RECORD, STATUS_MASK), _irq(0), _r(IRQ_REG, 0)]))
    slots = [gen.Slot(0, vno, start, SHORT_SYMBOLS, 0x08) for vno, start in zip(plan, starts)]
    sends = [base.Transmit(impairment=_impairment(rng)) for _ in slots]
    phase = base.Phase(superframe_symbols=starts[-1] + SPACING, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('irq_bus_error', outcomes, {4: ['record'] * 3, 1: ['record']})
        if len(back.records.get(4, [])) != 2:
            raise ValueError('irq_bus_error: the model keeps %d records of VNO 4' % len(back.records.get(4, [])))

    return base.Scenario('irq_bus_error', [car], [v4, v1], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         bus_errors=[(0, 0, 4, 1)], lost_records={4: 1}, late_ops=ops, check=check)


# 6 AND 7: A CLEAR AND A MASK WRITE SWEPT OVER THE CLOCK IN WHICH DROP OR BUS_ERROR SETS

# (bit before the set, aim j) of a clear sweep: each point with the bit set follows one that leaves it set (j <= 0)
CLEAR_POINTS = [(0, -3), (1, -3), (1, -2), (1, -1), (1, 0), (1, 1), (0, -2), (1, 2), (0, -1), (1, 3), (0, 0),
                (0, 1), (0, 2), (0, 3)]
# (mask bit written, aim j) of a mask sweep, the bit clear before the set and the mask bit the other way
MASK_POINTS = [(1, j) for j in (-2, -1, 0, 1, 2)] + [(0, j) for j in (-1, 0, 1)]


def _sweep_points():
    """('cal', None, None), then ('clear', init, j) and ('mask', value, j) in order."""
    return [('cal', None, None)] + [('clear', init, j) for init, j in CLEAR_POINTS] + \
        [('mask', value, j) for value, j in MASK_POINTS]


def _sweep_lines(kind, vno, responses, bit, cmp, point, status_set):
    """Set-up writes and the sweep of one point; returns the lines and whether the bit is set after it.

    The bit stays set after a clear in clock C exactly when C <= S ('Requests that meet': a clear in the clock
    hardware sets the bit leaves it set), and a mask write never changes the status."""
    what, value, j = point
    status, mask = _status(vno), _mask(vno)
    flag = 1 << bit
    lines = []
    if what == 'cal':
        if status_set:
            lines.append(_w(status, flag))
        lines.append(_sweep_event(kind, vno, responses, bit, cmp, status, flag, 0))
        return lines, False
    if what == 'clear':
        if value == 0 and status_set:
            lines.append(_w(status, flag))
        elif value == 1 and not status_set:
            raise ValueError('sweep point %s needs the bit set before it' % (point,))
        lines.append(_sweep_event(kind, vno, responses, bit, cmp, status, flag, j))
        return lines, j <= 0
    lines += [_w(status, W1C), _w(mask, flag - value * flag),
              _sweep_event(kind, vno, responses, bit, cmp, mask, value * flag, j)]
    return lines, True


def _sweep_covers(kind, bit):
    return [_cover_event(kind, bit, 0, 1, 0, -3, 3), _cover_event(kind, bit, 0, 1, 1, -3, 3),
            _cover_event(kind, bit, 1, 1, 0, -2, 2), _cover_event(kind, bit, 1, 0, 0, -1, 1)]


# Symbols from one window of irq_drop_sweep to the next: 7,040 clocks, a multiple of 320 (the 64-clock mf
# calendar, the 5-clock Farrow pattern of 16 Msym/s and the 10-clock det word), so every window meets the
# front end in the same phase and det decides it at the same distance from the stimulus.
DROP_SPACING = 1408


def irq_drop_sweep():
    """A write of one to VNO_STATUS.DROP and a VNO_IRQ_MASK write of the DROP bit, swept over the clock S in
    which a 'no detect' drop sets DROP for VNO 5.

    VNO 5 owns one window per point on one carrier, and no burst is sent in it, so the model drops it as
    'no detect'. det decides such a window at a clock fixed by the stimulus, so S lies a fixed distance L from
    the ADC line of the op's own wait, which comes 100 symbols before the window (DROP_SPACING keeps the phase).
    The first window calibrates L from the rise of irq[5] (DROP clear before, mask DROP); every later window
    aims the write's first access clock C at S + j and checks irq[5] and the status read after it against the
    rules of the specification (a clear and a set in one clock leave the bit set; irq follows the new status
    and mask from the second clock after the clock of the write, and one clock after a set). The clear is swept
    from S - 3 to S + 3 with DROP clear and with DROP set before, the mask from 0 to DROP from S - 2 to S + 2 and
    from DROP to 0 from S - 1 to S + 1; SWEEPECOVER fails the run if any of the 22 points is missed, and an S
    that moves fails the point.

    The other lines never move: VNO 2's record raises irq[2] (mask RECORD) before the sweeps and it must stay
    high, and every line but irq[5] must stay as it is in every clock of the sweeps (IRQFIX). VNO 6, with a
    clear mask, has a 'no detect' window between each two of VNO 5's, so its DROP sets and its line stays low.
    At the end VNO 6 reads DROP, and clearing VNO 2's RECORD lowers irq[2]."""
    base = _base()
    rng = gen.rng_for('irq_drop_sweep/impairments')
    car = _fast_carrier()
    v5 = base.Vno(5, ring_base=0x10500000, ring_stride=3, plan_base=0, plan_cap=32, irq_mask=DROP)
    v6 = base.Vno(6, ring_base=0x10600000, ring_stride=3, plan_base=64, plan_cap=32, irq_mask=0)
    v2 = base.Vno(2, ring_base=0x10200000, ring_stride=3, plan_base=128, plan_cap=4, irq_mask=RECORD)
    points = _sweep_points()
    slots = [gen.Slot(0, 2, FIRST, SHORT_SYMBOLS, 0x08)]
    sends = [base.Transmit(impairment=_impairment(rng))]
    ops = [(0, 0, [_allow(0x04)]),
           (0, FIRST + SPACING - 100, [_poll(_prod(2), 1, 0xFFFF), _wait(16), _irq(0x04),
                                       _r(IRQ_REG, 0x04), _allow(0x24), _fix(0xDF, 0x04)])]
    status_set = False
    for k, point in enumerate(points):
        start = FIRST + SPACING + DROP_SPACING * (k + 1)
        slots.append(gen.Slot(0, 5, start, SHORT_SYMBOLS, 0x08))
        sends.append(base.Transmit(present=False))
        slots.append(gen.Slot(0, 6, start + DROP_SPACING // 2, SHORT_SYMBOLS, 0x08))
        sends.append(base.Transmit(present=False))
        lines, status_set = _sweep_lines(1, 5, 0, 2, W1C, point, status_set)
        ops.append((0, start - 100, lines))
    end = FIRST + SPACING + DROP_SPACING * (len(points) + 1)
    ops.append((0, end - 100, _sweep_covers(1, 2) + [
        _r(_status(6), DROP, STATUS_MASK), _r(base.stat_reg(5, records.EVT_DROP['no_detect']), len(points)),
        _w(_status(5), W1C), _w(_mask(5), DROP), _r(_status(5), 0, STATUS_MASK), _fix(0, 0), _irq(0x04),
        _wi(_status(2), RECORD, 0x04, 0), _r(IRQ_REG, 0), _allow(0)]))
    phase = base.Phase(superframe_symbols=end + 400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('irq_drop_sweep', outcomes, {2: ['record'], 5: ['no_detect'] * len(points),
                                                      6: ['no_detect'] * len(points)})

    return base.Scenario('irq_drop_sweep', [car], [v5, v6, v2], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         late_ops=ops, check=check)


def irq_bus_error_sweep():
    """A write of one to VNO_STATUS.BUS_ERROR and a VNO_IRQ_MASK write of the BUS_ERROR bit, swept over the clock
    S in which an error response sets BUS_ERROR for VNO 3.

    VNO 3's write responses are held, and before each record the memory model is told to answer the first
    burst of the record with SLVERR. The op releases the held responses and places the write against the last
    of them, as irq_clear_sweep does for RECORD; the first record calibrates the distance from the last
    response to S (mask BUS_ERROR, the bit clear before). Each point is checked against the rules of the
    specification on irq[3] and on RECORD and BUS_ERROR in the status read after it; DROP (the 'bus error' drop
    of the record) is left out of that comparison and masked, because it sets when the record is released.
    The sweep covers the clear from S - 3 to S + 3 with BUS_ERROR clear and set before, the mask from 0 to
    BUS_ERROR from S - 2 to S + 2 and back from S - 1 to S + 1. After each point the status reads DROP and
    HALTED, RING_PROD stays 0, DROP is cleared and RESTART clears HALTED before the next record. Every record
    of the sweep is lost to its error response (the model counts 23 'bus error' drops), and a last record,
    its responses released, is written as record 0 and sets RECORD without raising irq[3].

    irq[2] is raised by a record of VNO 2 before the sweeps and must stay high, and every line but irq[3] must
    stay as it is in every clock from then until the end (IRQFIX)."""
    base = _base()
    rng = gen.rng_for('irq_bus_error_sweep/impairments')
    car = _fast_carrier()
    v3 = base.Vno(3, ring_base=0x10300000, ring_log2=5, ring_stride=3, plan_base=0, plan_cap=32,
                  irq_mask=BUS_ERROR)
    v2 = base.Vno(2, ring_base=0x10200000, ring_stride=3, plan_base=64, plan_cap=4, irq_mask=RECORD)
    s3 = _status(3)
    ctrl3 = base.vno_reg(3, base.VNO_CTRL)
    points = _sweep_points()
    n = _responses(v3, 0)       # every record of the sweep is written as SEQ 0, because RING_PROD stays at 0
    slots = [gen.Slot(0, 2, FIRST, SHORT_SYMBOLS, 0x08)]
    ops = [(0, 0, [_allow(0x04), _hold(3)]),
           (0, FIRST + SPACING - 100, [_poll(_prod(2), 1, 0xFFFF), _wait(16), _irq(0x04),
                                       _r(IRQ_REG, 0x04), _allow(0x0C), _fix(0xF7, 0x04)])]
    status_set = False
    for k, point in enumerate(points):
        start = FIRST + SPACING * (k + 2)
        slots.append(gen.Slot(0, 3, start, SHORT_SYMBOLS, 0x08))
        lines, status_set = _sweep_lines(0, 3, n, 1, RECORD | BUS_ERROR, point, status_set)
        lines = [_berr(3, 1)] + lines + [
            _poll(s3, DROP | HALTED, DROP | HALTED), _r(_prod(3), 0, 0xFFFF), _w(s3, DROP), _w(ctrl3, 3),
            _poll(s3, 0, HALTED)]
        ops.append((0, start - 100, lines))
    last = FIRST + SPACING * (len(points) + 2)
    slots.append(gen.Slot(0, 3, last, SHORT_SYMBOLS, 0x08))
    ops.append((0, last - 100, _sweep_covers(0, 1) + [
        _w(s3, W1C), _w(_mask(3), BUS_ERROR), _r(s3, 0, STATUS_MASK), _release(3)]))
    ops.append((0, last + SPACING - 100, [
        _poll(_prod(3), 1, 0xFFFF), _wait(16), _r(s3, RECORD, STATUS_MASK),
        _r(base.stat_reg(3, records.EVT_DROP['bus_error']), len(points)), _fix(0, 0), _irq(0x04),
        _wi(_status(2), RECORD, 0x04, 0), _r(IRQ_REG, 0), _allow(0)]))
    sends = [base.Transmit(impairment=_impairment(rng)) for _ in slots]
    phase = base.Phase(superframe_symbols=last + SPACING + 400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('irq_bus_error_sweep', outcomes, {2: ['record'], 3: ['record'] * (len(points) + 1)})
        if len(back.records.get(3, [])) != 1:
            raise ValueError('irq_bus_error_sweep: the model keeps %d records of VNO 3' % len(back.records.get(3, [])))
        if back.stats.get((3, records.EVT_DROP['bus_error']), 0) != len(points):
            raise ValueError('irq_bus_error_sweep: the model counts %d bus errors' % back.stats.get(
                (3, records.EVT_DROP['bus_error']), 0))

    return base.Scenario('irq_bus_error_sweep', [car], [v3, v2], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         lost_records={3: len(points)}, late_ops=ops, check=check)


# B: EXACT QUOTA DROPS

# VNO 1's bursts in plan order: (long code, quota written before the burst or None)
QUOTA_PLAN = [(0, None), (0, None), (1, None), (0, None), (0, None), (0, None),
              (1, 9), (0, None), (0, None), (0, 3), (1, None)]
QUOTA_FIRST = 4


def quota_decisions(plan=QUOTA_PLAN, quota=QUOTA_FIRST):
    """Admissions by the specification: a codeword takes 1 page (4 for N = 6144) if the pages held plus its own
    stay within the quota in force, and no page is freed while the responses are held."""
    held, out = 0, []
    for long_code, written in plan:
        quota = quota if written is None else written
        need = 4 if long_code else 1
        granted = held + need <= quota
        held += need if granted else 0
        out.append((granted, held, quota))
    return out


def quota_exact():
    """VNO 1 has a quota of 4 pages and its AXI write responses are held from before its first burst until after
    its last, so no page it takes is freed and the model decides every admission. Its eleven bursts on one
    carrier use the short code (1 page) and the long code (4 pages): S S L S S S, then the quota is written to
    9: L S S, then to 3, below the 9 pages held: S L. The refusals are the long burst over a quota of 4 with 2
    pages held, the sixth burst at 4 of 4, the ninth at 9 of 9 and the last two under a quota of 3, so 5 quota
    drops, 6 records and 9 pages held. VNO 2 sends short bursts in between with its own ring and quota and loses
    none. The quota drop counter and VNO_PAGES are read after each group, and at the end every counter of both
    VNOs, the producer indices and every record are compared with the model, which decides the same admissions
    on its own (the check compares its decisions with the ones above)."""
    base = _base()
    rng = gen.rng_for('quota_exact/impairments')
    car = _fast_carrier()
    v1 = base.Vno(1, quota=QUOTA_FIRST, ring_base=0x10000000, ring_stride=7, plan_base=0, plan_cap=16)
    v2 = base.Vno(2, quota=2, ring_base=0x10100000, ring_stride=7, plan_base=32, plan_cap=4)
    decisions = quota_decisions()
    slots, sends, late_writes, late_reads, ops = [], [], [], [], []
    start = 600                 # the first admission well after the stall starts
    quota_drop = base.stat_reg(1, records.EVT_DROP['quota'])
    pages1 = base.vno_reg(1, base.VNO_PAGES)
    refused = 0
    for k, ((long_code, written), (granted, held, _)) in enumerate(zip(QUOTA_PLAN, decisions)):
        if written is not None:
            # a quiet gap around the write, beyond the model's margins on admission
            late_writes.append((0, start + 200, base.vno_reg(1, base.VNO_QUOTA), written))
            start += 1400
        length = LONG_SYMBOLS if long_code else SHORT_SYMBOLS
        slots.append(gen.Slot(0, 1, start, length, 0x40 if long_code else 0x08))
        sends.append(base.Transmit(modcod_index=6 if long_code else 3, impairment=_impairment(rng)))
        start += length + SPACING - SHORT_SYMBOLS
        refused += int(not granted)
        last_of_group = k + 1 == len(QUOTA_PLAN) or QUOTA_PLAN[k + 1][1] is not None
        if last_of_group:
            # counters and pages read once the group's last admission is long decided
            late_reads.append((0, start - 200, pages1, 0x7F))
            ops.append((0, start - 190, [_r(quota_drop, refused), _r(base.stat_reg(2, records.EVT_DROP['quota']), 0),
                                         _r(_status(1), DROP, DROP)]))
        if k in (1, 5, 8):
            slots.append(gen.Slot(0, 2, start, SHORT_SYMBOLS, 0x08))
            sends.append(base.Transmit(modcod_index=3, impairment=_impairment(rng)))
            start += SPACING
    stall_clocks = int((start + 600) * car.clocks_per_symbol)
    phase = base.Phase(superframe_symbols=start + 400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    expected = [granted for granted, _, _ in decisions]

    def check(sc, outcomes, back):
        got = [granted for _, vno, _, _, granted in back.quota_log if vno == 1]
        if got != expected:
            raise ValueError('quota_exact: the model admits %s, the specification %s' % (got, expected))
        drops = back.stats.get((1, records.EVT_DROP['quota']), 0)
        kept = len(back.records.get(1, []))
        print('quota_exact model: VNO 1 %d quota drops, %d records; VNO 2 %d records' % (
            drops, kept, len(back.records.get(2, []))))
        if drops != expected.count(False) or kept != expected.count(True):
            raise ValueError('quota_exact: %d drops and %d records in the model' % (drops, kept))
        _expect_outcomes('quota_exact', outcomes, {2: ['record'] * 3})

    return base.Scenario('quota_exact', [car], [v1, v2], {3: QPSK_SHORT, 6: QPSK_LONG}, [1, 6], [phase],
                         noise_sigma=sigma, stalls=[(0, 0, 1, stall_clocks)], late_writes=late_writes,
                         late_reads=late_reads, late_ops=ops, quota_vnos=[1], check=check)


# C: DROP SET BY DROPS OF OTHER REASONS

def _others(vno, vnos, record_vnos):
    """Reads of every other VNO_STATUS: no drop, error or halt, and RECORD where it is known to be set."""
    lines = []
    for other in vnos:
        if other == vno:
            continue
        known = other in record_vnos
        lines.append(_r(_status(other), RECORD if known else 0,
                        BUS_ERROR | DROP | HALTED | (RECORD if known else 0)))
    return lines


def _drop_raised(vno, counter, count, held, others):
    """A drop under a mask of DROP: the counter, then the status at once, the line, then mask and W1C writes."""
    line = 1 << vno
    lines = [_fix(0xFF & ~line, held), _allow(held | line),
             _poll(counter, count), _r(_status(vno), DROP, STATUS_MASK),
             _wait(16), _irq(held | line), _r(IRQ_REG, held | line)] + others
    lines += [_wi(_status(vno), 0, held | line, held | line),
              _wi(_status(vno), RECORD | BUS_ERROR, held | line, held | line),
              _wi(_mask(vno), RECORD | BUS_ERROR, held | line, held),
              _r(_status(vno), DROP, STATUS_MASK),
              _wi(_mask(vno), DROP, held, held | line),
              _wi(_status(vno), DROP, held | line, held),
              _r(_status(vno), 0, STATUS_MASK), _irq(held), _r(IRQ_REG, held),
              _fix(0xFF, held), _allow(held)]
    return lines


def _drop_masked(vno, counter, count, held, others):
    """A drop under a mask without DROP: the status, then the counter at once, the line low, then mask writes."""
    line = 1 << vno
    lines = [_w(_mask(vno), RECORD | BUS_ERROR), _fix(0xFF, held), _allow(held),
             _poll(_status(vno), DROP, DROP), _r(counter, count),
             _wait(16), _irq(held), _r(IRQ_REG, held), _r(_status(vno), DROP, STATUS_MASK)] + others
    lines += [_fix(0xFF & ~line, held), _allow(held | line),
              _wi(_mask(vno), DROP, held, held | line),
              _wi(_mask(vno), 0, held | line, held),
              _wi(_mask(vno), W1C, held, held | line),
              _wi(_status(vno), RECORD | BUS_ERROR, held | line, held | line),
              _wi(_status(vno), DROP, held | line, held),
              _r(_status(vno), 0, STATUS_MASK), _irq(held), _r(IRQ_REG, held),
              _w(_mask(vno), DROP), _fix(0xFF, held), _allow(held)]
    return lines


def irq_drop_reasons():
    """DROP and irq for the drops 'overrun', 'header error', 'header mismatch' and 'quota', each on its own VNO
    with VNO_IRQ_MASK set to DROP.

    Carriers 0 to 2 repeat overrun_after_admission: VNO 6's burst on the 16 Msym/s carrier 2, whose region is far
    below the rule, waits behind two L0 = 96 preambles of VNOs 0 and 7 and is dropped as 'overrun' after its
    admission. The other drops follow one by one on the 16 Msym/s carrier 3: 'header error' of VNO 1 (6 header
    bits inverted), 'header mismatch' of VNO 3 (a header naming VNO 0) and 'quota' of VNO 4 (quota 0, so every
    codeword is refused). A record of VNO 2 raises irq[2] (mask RECORD) first, and the line must stay high until
    the last write of the run clears RECORD. VNOs 0 and 7 have records and a mask of DROP, so their lines stay low.

    The clock in which such a drop sets DROP is not known from the stimulus, so nothing here is aimed at it.
    What is checked, for each reason:

    * from before the drop to after its clear, every line but the VNO's own stays as it is in every clock
      (IRQFIX), and every other VNO_STATUS reads no drop;
    * once the counter of the reason reads the new count, VNO_STATUS reads DROP in the next access, and
      irq and the IRQ register show the line 16 clocks later;
    * writes of 0 and of RECORD and BUS_ERROR to VNO_STATUS leave the line high, a mask without DROP lowers it
      and the status keeps DROP, a mask of DROP raises it, and a write of one to DROP clears the bit and lowers
      the line, each seen first in the second clock after the write's first access clock and not in the clock
      before.

    Header error, header mismatch and quota then come again under a mask of RECORD and BUS_ERROR. The line must
    stay low in every clock; once VNO_STATUS reads DROP the counter reads the new count in the next access;
    then mask writes raise and lower the line and a W1C write clears it as above. The statistics, records and
    window counts of every VNO are compared with the model at the end as in every scenario.

    Not checked: the clock of each set, so a clear or mask write in the clock of one of these sets is left to
    irq_drop_sweep ('no detect') and to the meet_out unit test. A drop whose counter and DROP both change
    between two APB accesses reads the same either way, so an offset of one or two clocks between them is not
    seen. The drops 'plan conflict', 'carrier disabled' and 'flushed' are not produced here, and 'overrun' is
    not run under a mask without DROP."""
    base = _base()
    rng = gen.rng_for('irq_drop_reasons/impairments')
    level = 4000.0
    carriers = [
        gen.Carrier(index=0, rate=1e6, centre=5.3125e6, rolloff=1, uwsel=1, l0=96, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=1, rate=1e6, centre=8.5e6, rolloff=1, uwsel=2, l0=96, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=2, rate=16e6, centre=-20e6, rolloff=1, uwsel=0, l0=32, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=3, rate=16e6, centre=20e6, rolloff=1, uwsel=3, l0=64, win=16, loop=0xA5, amplitude=level),
    ]
    masks = {0: DROP, 1: DROP, 2: RECORD, 3: DROP, 4: DROP, 5: DROP, 6: DROP, 7: DROP}
    vnos = [base.Vno(v, quota=0 if v == 4 else 16, ring_base=0x10000000 + 0x100000 * v, ring_stride=3,
                     plan_base=8 * v, plan_cap=4, irq_mask=masks[v]) for v in range(8)]
    vno_list = list(range(8))
    slow = max(c.clocks_per_symbol for c in carriers)
    fast = carriers[3].clocks_per_symbol

    def at(clocks):
        return clocks / slow

    # overrun after admission on carriers 0 to 2, as in overrun_after_admission
    slots = [gen.Slot(0, 0, 100, 960, 0x08), gen.Slot(1, 7, 101, 960, 0x08), gen.Slot(2, 6, 3824, 900, 0x08)]
    sends = [base.Transmit(impairment=_impairment(rng)) for _ in slots]

    # the held line, and the overrun of VNO 6 under mask DROP
    slots.append(gen.Slot(3, 2, FIRST, SHORT_SYMBOLS, 0x08))
    sends.append(base.Transmit(impairment=_impairment(rng)))
    ops = [(0, 0, [_allow(0x44)]),
           (0, at((FIRST - 100) * fast), [_poll(_prod(2), 1, 0xFFFF), _wait(16), _irq(0x04, 0xBF),
                                          _r(IRQ_REG, 0x04, 0xBF), _fix(0xBF, 0x04)])]
    overrun = base.stat_reg(6, records.EVT_DROP['overrun'])
    ops.append((0, at(3000 * carriers[2].clocks_per_symbol),
                _drop_raised(6, overrun, 1, 0x04, _others(6, vno_list, {2}))))

    # the other reasons on carrier 3, first under mask DROP, then masked
    plan = [(1, 'header_error', 'raised'), (3, 'header_mismatch', 'raised'), (4, 'quota', 'raised'),
            (1, 'header_error', 'masked'), (3, 'header_mismatch', 'masked'), (4, 'quota', 'masked')]
    first = 6000                # carrier 3 symbols, 30,000 clocks, after the overrun and its checks
    counts = {}
    for k, (vno, reason, how) in enumerate(plan):
        start = first + SPACING * k
        slots.append(gen.Slot(3, vno, start, SHORT_SYMBOLS, 0x08))
        sends.append(base.Transmit(header_flips=6 if reason == 'header_error' else 0,
                                   vno_tag=0 if reason == 'header_mismatch' else None, impairment=_impairment(rng)))
        counts[(vno, reason)] = counts.get((vno, reason), 0) + 1
        counter = base.stat_reg(vno, records.EVT_DROP[reason])
        others = _others(vno, vno_list, {2})
        if how == 'raised':
            lines = _drop_raised(vno, counter, counts[(vno, reason)], 0x04, others)
        else:
            lines = _drop_masked(vno, counter, counts[(vno, reason)], 0x04, others)
        ops.append((0, at((start - 100) * fast), lines))

    # the held line falls last
    end = first + SPACING * len(plan)
    ops.append((0, at((end - 100) * fast), [
        _poll(_prod(0), 1, 0xFFFF), _poll(_prod(7), 1, 0xFFFF), _wait(16),
        _r(_status(0), RECORD, STATUS_MASK), _r(_status(7), RECORD, STATUS_MASK),
        _r(_status(2), RECORD, STATUS_MASK), _irq(0x04),
        _fix(0, 0), _wi(_status(2), RECORD, 0x04, 0), _r(IRQ_REG, 0), _allow(0)]))
    phase = base.Phase(superframe_symbols=int(at(end * fast)) + 100, plans=[slots], sends=[sends])
    stall_clocks = int(end * fast) + 20000
    sigma = channel.sigma_for(20.0, level, 16e6)

    def check(sc, outcomes, back):
        _expect_outcomes('irq_drop_reasons', outcomes, {
            0: ['record'], 7: ['record'], 6: ['overrun after admission'], 2: ['record'],
            1: ['rejected'] * 2, 3: ['rejected'] * 2, 4: ['rejected'] * 2})
        wanted = dict(counts)
        wanted[(6, 'overrun')] = 1
        for (vno, reason), count in wanted.items():
            got = back.stats.get((vno, records.EVT_DROP[reason]), 0)
            if got != count:
                raise ValueError('irq_drop_reasons: the model counts %d %s drops of VNO %d, the script assumes %d'
                                 % (got, reason, vno, count))
        for vno in vno_list:
            drops = sum(back.stats.get((vno, records.EVT_DROP[reason]), 0) for reason in records.DROP_REASONS)
            if drops != sum(count for (v, _), count in wanted.items() if v == vno):
                raise ValueError('irq_drop_reasons: VNO %d has %d drops in the model' % (vno, drops))

    return base.Scenario('irq_drop_reasons', carriers, vnos, {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         region_words={2: 78}, stalls=[(0, 0, 4, stall_clocks)], quota_vnos=[4], late_ops=ops,
                         check=check)


# D: DROP SET BY PLAN CONFLICT, CARRIER DISABLED AND FLUSHED DROPS

def _drop_counters(vno, reason):
    """Reads of the nine drop counters of a VNO: one drop of the reason and none of any other."""
    base = _base()
    return [_r(base.stat_reg(vno, records.EVT_DROP[other]), int(other == reason)) for other in records.DROP_REASONS]


def irq_drop_more_reasons():
    """DROP and irq for one 'carrier disabled', one 'plan conflict' and one 'flushed' drop, each the only window
    outcome of its own VNO (3, 1 and 5) and each under VNO_IRQ_MASK set to DROP.

    A record of VNO 2 (mask RECORD) on the 16 Msym/s carrier 0 raises irq[2] first, and the line must stay high
    in every clock until the last write of the run clears RECORD. The drops then follow one at a time:

    * 'carrier disabled': carrier 2 (16 Msym/s) is disabled, and VNO 3's window on it comes 2,000 clocks later
      with a burst on air;
    * 'plan conflict': on the 2 Msym/s carrier 1, VNO 1's window starts 8 symbols after a burst of VNO 2, so its
      span starts before the end of that detected burst's preamble and det drops it. VNO 2's record of that
      burst sets RECORD again, which is already set;
    * 'flushed': VNO 5 is disabled during the payload of its long-code burst, so the codeword is flushed when it
      finishes demapping.

    Each drop is checked as in irq_drop_reasons under a mask of DROP. From before the drop, while its counter and
    status still read 0, every other line stays as it is in every clock, and every other VNO_STATUS reads no drop.
    The status reads DROP once the counter of the reason reads 1, the line follows the status and mask writes,
    and a write of one to DROP clears the bit and lowers the line. After each drop the VNO's nine drop counters
    read one drop of that reason only. VNOs 0, 4, 6 and 7 have every status bit enabled and no slot, so an event
    of theirs would move a held line.

    Not checked: the clock in which each drop sets DROP, and these reasons under a mask without DROP."""
    base = _base()
    rng = gen.rng_for('irq_drop_more_reasons/impairments')
    level = 4000.0
    carriers = [
        gen.Carrier(index=0, rate=16e6, centre=-20e6, rolloff=1, uwsel=0, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=1, rate=2e6, centre=5e6, rolloff=1, uwsel=1, l0=96, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=2, rate=16e6, centre=20e6, rolloff=1, uwsel=3, l0=64, win=16, loop=0xA5, amplitude=level),
    ]
    masks = {1: DROP, 2: RECORD, 3: DROP, 5: DROP}
    vnos = [base.Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_stride=3, plan_base=8 * v, plan_cap=4,
                     irq_mask=masks.get(v, W1C)) for v in range(8)]
    vno_list = list(range(8))
    slow = carriers[1].clocks_per_symbol
    fast = carriers[0].clocks_per_symbol
    others = {vno: _others(vno, vno_list, {2}) for vno in vno_list}

    def at(clocks):
        return clocks / slow

    def segment(vno, reason):
        counter = base.stat_reg(vno, records.EVT_DROP[reason])
        lines = _drop_raised(vno, counter, 1, 0x04, others[vno])
        # Read the counter and status clear once the other lines are held, so the drop must fall inside the hold.
        lines[2:2] = [_r(counter, 0), _r(_status(vno), 0, STATUS_MASK)]
        return lines + _drop_counters(vno, reason)

    # the held line
    slots = [gen.Slot(0, 2, FIRST, SHORT_SYMBOLS, 0x08)]
    sends = [base.Transmit(impairment=_impairment(rng))]
    ops = [(0, 0, [_allow(0x04)]),
           (0, at((FIRST - 100) * fast), [_poll(_prod(2), 1, 0xFFFF), _wait(16), _irq(0x04), _r(IRQ_REG, 0x04),
                                          _fix(0xFF, 0x04)])]

    # carrier disabled: carrier 2 off well before VNO 3's window
    disable = 10000
    car2 = carriers[2]
    late_writes = [(0, at(disable), base.car_reg(2, base.CAR_CTRL), base.car_ctrl(car2, 0))]
    slots.append(gen.Slot(2, 3, int((disable + 2000) / car2.clocks_per_symbol), SHORT_SYMBOLS, 0x08))
    sends.append(base.Transmit(impairment=_impairment(rng)))
    ops.append((0, at(disable + 200), segment(3, 'carrier_disabled')))

    # plan conflict: VNO 1's window inside the preamble of VNO 2's burst
    pacer = 400
    length = SHORT_SYMBOLS + 32     # the short code after an L0 = 96 preamble
    slots += [gen.Slot(1, 2, pacer, length, 0x08), gen.Slot(1, 1, pacer + 8, length, 0x08)]
    sends += [base.Transmit(impairment=_impairment(rng)), base.Transmit(present=False)]
    ops.append((0, pacer - 25, segment(1, 'plan_conflict')))

    # flushed: VNO 5 disabled 8,000 clocks into its long burst
    flush = 34000
    off = flush + 8000
    slots.append(gen.Slot(0, 5, int(flush / fast), LONG_SYMBOLS, 0x40))
    sends.append(base.Transmit(modcod_index=6, impairment=_impairment(rng)))
    late_writes.append((0, at(off), base.vno_reg(5, base.VNO_CTRL), 0))
    ops.append((0, at(off + 400), segment(5, 'flushed')))

    # the held line falls last, after VNO 2's second record
    pacer_end = (pacer + length) * slow
    ops.append((0, at(pacer_end + 400), [
        _poll(_prod(2), 2, 0xFFFF), _wait(16)] + _statuses(vno_list, {2: RECORD}) + [
        _irq(0x04), _fix(0, 0), _wi(_status(2), RECORD, 0x04, 0), _r(IRQ_REG, 0), _allow(0)]))
    phase = base.Phase(superframe_symbols=int(at(pacer_end)) + 200, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, level, 16e6)
    wanted = {1: 'plan_conflict', 3: 'carrier_disabled', 5: 'flushed'}

    def check(sc, outcomes, back):
        # VNO 5's codeword is decoded in the model and flushed when its records are numbered
        _expect_outcomes('irq_drop_more_reasons', outcomes, {
            2: ['record', 'record'], 1: ['plan_conflict'], 3: ['carrier_disabled'], 5: ['record']})
        for vno in vno_list:
            for reason in records.DROP_REASONS:
                got = back.stats.get((vno, records.EVT_DROP[reason]), 0)
                if got != int(wanted.get(vno) == reason):
                    raise ValueError('irq_drop_more_reasons: the model counts %d %s drops of VNO %d' % (
                        got, reason, vno))
        if back.records.get(5):
            raise ValueError('irq_drop_more_reasons: the model writes a record of VNO 5')

    return base.Scenario('irq_drop_more_reasons', carriers, vnos, {3: QPSK_SHORT, 6: QPSK_LONG}, [1, 6], [phase],
                         noise_sigma=sigma, late_writes=late_writes, late_ops=ops, check=check)


SCENARIOS = {
    'irq_vno_lines': irq_vno_lines,
    'irq_mask': irq_mask,
    'irq_clear_sweep': irq_clear_sweep,
    'irq_bus_error': irq_bus_error,
    'irq_drop_sweep': irq_drop_sweep,
    'irq_bus_error_sweep': irq_bus_error_sweep,
    'quota_exact': quota_exact,
    'irq_drop_reasons': irq_drop_reasons,
    'irq_drop_more_reasons': irq_drop_more_reasons,
}
