import dataclasses

from . import btp, channel, gen, records
from .scen_irq import (BUS_ERROR, DROP, HALTED, RECORD, SHORT_SYMBOLS, SPACING, STATUS_MASK, W1C, QPSK_SHORT,
                       _allow, _berr, _cover, _cover_event, _expect_outcomes, _fast_carrier, _hold, _impairment,
                       _mask, _poll, _prod, _r, _release, _responses, _status, _sweep, _sweep_event, _w, _wait, _wi)

QPSK_THIRD = (1 << 16) | (0 << 2) | 0    # QPSK, n1536_r1_3, 16 beats, so one burst per record
FIRST = 240
AFTER_END = SHORT_SYMBOLS + 600          # symbols from a slot start to an op that finds its codeword decoded

# A record is released no earlier than its last write response B, and RECORD sets once the release is counted,
# in clock S = B + 2 of this revision. Aims from S - 3 to S + 1 therefore include the clock of the release and
# of the RING_PROD advance, and the specified outcome is the same in each of them.
RELEASE_POINTS = (-3, -2, -1, 0, 1)


def _base():
    # imported late, because scenario.py imports this module for its table
    from . import scenario
    return scenario


def _cons(v):
    base = _base()
    return base.vno_reg(v, base.RING_CONS)


def _ctrl(v):
    base = _base()
    return base.vno_reg(v, base.VNO_CTRL)


def _two_entry_ring(v1):
    # VNO 1's ring cut to two entries while it is disabled before the first strobe
    base = _base()
    ring = dataclasses.replace(v1, ring_log2=1)
    ring_cfg = ring.ring_log2 | (ring.ring_stride << 8)
    return ring, [(0, -300, _ctrl(1), 0),
                  (0, -280, base.vno_reg(1, base.RING_BASE), ring.ring_base),
                  (0, -280, base.vno_reg(1, base.RING_CFG), ring_cfg),
                  (0, -260, _ctrl(1), 1)]


# RING_CONS WRITE IN THE CLOCK RING_PROD ADVANCES

def meet_cons_at_prod():
    """VNO 1 has a ring of two entries that is full when each swept record is released: one record written with
    its responses held, one record behind RING_CONS, and the next codeword waiting for an entry. The sweep
    releases the record and writes RING_CONS one higher from S - 3 to S + 1, which includes the clock in which
    RING_PROD advances. Both must take effect (RING_PROD and RING_CONS read back), and the entry freed by the
    write alone lets the waiting codeword go out as the next record, with the next sequence number.

    The sweep writes only even RING_CONS values, because it models its write as a VNO_STATUS clear of the low
    bits and RECORD must stay set. Each odd record is released whole and its RING_CONS written plainly.
    The model is given a ring of 16 entries, since the room that the sweep writes make is not in its view,
    and the ring is cut to two entries while the VNO is disabled before the first strobe."""
    base = _base()
    rng = gen.rng_for('meet_cons_at_prod/impairments')
    car = _fast_carrier()
    v1 = base.Vno(1, ring_base=0x10000000, ring_log2=4, ring_stride=3, plan_base=0, plan_cap=16, irq_mask=RECORD)
    ring, late_writes = _two_entry_ring(v1)
    s1 = _status(1)
    swept = [2 + 2 * k for k in range(len(RELEASE_POINTS))]
    count = swept[-1] + 2
    starts = [FIRST + SPACING * k for k in range(count)]

    def plain(record):
        # release the odd record, then free one entry for the codeword that waits behind it
        return [_release(1), _poll(_prod(1), record + 1, 0xFFFF), _hold(1), _r(_cons(1), record - 1, 0xFFFF),
                _w(_cons(1), record)]

    ops = [(0, 0, [_allow(0x02), _hold(1)]),
           (0, starts[0] + AFTER_END, [_sweep(1, _responses(ring, 0), s1, RECORD, 0)]),
           (0, starts[1] + AFTER_END, plain(1))]
    covers = []
    for record, j in zip(swept, RELEASE_POINTS):
        lines = [_r(_prod(1), record, 0xFFFF), _r(_cons(1), record - 1, 0xFFFF), _w(s1, W1C),
                 _sweep(1, _responses(ring, record), _cons(1), record, j),
                 _r(_prod(1), record + 1, 0xFFFF), _r(_cons(1), record, 0xFFFF)]
        ops.append((0, starts[record + 1] + AFTER_END, lines))
        if record + 2 < count:
            ops.append((0, starts[record + 2] + AFTER_END, plain(record + 1)))
        covers.append(_cover(0, record & 7, 0, j, j))
    end = starts[-1] + SPACING + AFTER_END
    ops.append((0, end, covers + [_release(1), _poll(_prod(1), count, 0xFFFF), _w(_cons(1), count),
                                  _r(s1, RECORD, STATUS_MASK), _wi(s1, RECORD, 0x02, 0), _allow(0)]))
    slots = [gen.Slot(0, 1, start, SHORT_SYMBOLS, 0x08) for start in starts]
    sends = [base.Transmit(impairment=_impairment(rng)) for _ in slots]
    phase = base.Phase(superframe_symbols=end + 400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('meet_cons_at_prod', outcomes, {1: ['record'] * count})
        ring_lines = back.rings[1]
        if len(ring_lines) != 2 or ring_lines[1][2] != ring.ring_log2 or ring_lines[1][0] != 0:
            raise ValueError('meet_cons_at_prod: the model does not take every record into the ring of two entries')

    return base.Scenario('meet_cons_at_prod', [car], [v1], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         late_writes=late_writes, late_ops=ops, check=check)


# VNO DISABLE IN THE CLOCK A RECORD IS RELEASED

def meet_disable_at_release():
    """VNO 2 has one burst per superframe, and its responses are held. After the calibrating superframe, each
    record is released against a VNO_CTRL write of 0 swept from S - 3 to S + 1, which includes the clock of
    the release. The record must be released as usual: RING_PROD advances and 'record written' counts it,
    with nothing flushed and no drop. The VNO is enabled again at once, well before the next strobe, because a
    disabled VNO stops its scan until the strobe after its enable. Records and counters are compared with the
    model, which sees no disable, and that is the outcome the specification gives."""
    base = _base()
    rng = gen.rng_for('meet_disable_at_release/impairments')
    car = _fast_carrier()
    v2 = base.Vno(2, ring_base=0x10200000, ring_stride=3, plan_base=0, plan_cap=4, irq_mask=RECORD)
    s2 = _status(2)
    count = len(RELEASE_POINTS) + 1
    superframe = FIRST + AFTER_END + 700
    ops = [(0, 0, [_allow(0x04), _hold(2)]),
           (0, FIRST + AFTER_END, [_sweep(2, _responses(v2, 0), s2, RECORD, 0)])]
    for k, j in enumerate(RELEASE_POINTS, start=1):
        at = superframe * k + FIRST + AFTER_END
        ops.append((0, at, [_r(_prod(2), k, 0xFFFF), _w(s2, W1C), _sweep(2, _responses(v2, k), _ctrl(2), 0, j),
                            _w(_ctrl(2), 1), _r(_prod(2), k + 1, 0xFFFF),
                            _r(base.stat_reg(2, records.EVT_RECORD), k + 1),
                            _r(base.stat_reg(2, records.EVT_DROP['flushed']), 0),
                            _r(s2, RECORD, STATUS_MASK), _r(base.vno_reg(2, base.VNO_PAGES), 0, 0x7F)]))
    ops.append((0, superframe * count, [_release(2), _cover(0, 0, 0, RELEASE_POINTS[0], RELEASE_POINTS[-1]),
                                        _wi(s2, RECORD, 0x04, 0), _allow(0)]))
    plan = [gen.Slot(0, 2, FIRST, SHORT_SYMBOLS, 0x08)]
    sends = [[base.Transmit(impairment=_impairment(rng))] for _ in range(count)]
    phase = base.Phase(superframe_symbols=superframe, plans=[plan] * count, sends=sends)
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('meet_disable_at_release', outcomes, {2: ['record'] * count})
        if back.stats.get((2, records.EVT_DROP['flushed']), 0):
            raise ValueError('meet_disable_at_release: the model flushes a codeword')

    return base.Scenario('meet_disable_at_release', [car], [v2], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma,
                         late_ops=ops, check=check)


# RESTART IN THE CLOCK OF THE ERROR RESPONSE THAT HALTS THE RING

# Aims relative to the error response E, which is the record's only response. HALTED is set from E + 1, so a
# RESTART with C <= E finds the ring running and is lost, and one with C >= E + 1 is taken.
RESTART_POINTS = (-1, 0, 1, 2)
# The sweep aims at the clock S in which BUS_ERROR sets, which its calibration puts one clock after the
# response in this revision. Another distance shifts every point, and the reads after them then fail.
SET_AFTER_ERROR = 1


def meet_restart_at_error():
    """Each record of VNO 3 is one burst (the rate 1/3 code, K = 512) whose only write response is SLVERR.
    The responses are held, and a write of VNO_CTRL = 3 (EN and RESTART) is placed in clock E + j of that
    response for j from -1 to 2. The first record calibrates the distance from the response to the clock in
    which BUS_ERROR sets, and HALTED reads 1 from E + 1 (Formal checks, a_halt_on_error).

    For C <= E the ring is not yet halted when the write takes effect, so the RESTART does nothing and HALTED
    stays set, still set 2,000 clocks later, until a second RESTART. For C >= E + 1 the RESTART is taken and
    HALTED clears by itself once the record has left as 'bus error'. RING_PROD stays 0 throughout, and a last
    record with good responses is written as record 0. The mask is 0 during the points, so the sweep checks
    only the placement, and the reads after each point check the outcome."""
    base = _base()
    rng = gen.rng_for('meet_restart_at_error/impairments')
    car = _fast_carrier()
    v3 = base.Vno(3, ring_base=0x10300000, ring_stride=3, plan_base=0, plan_cap=16, irq_mask=BUS_ERROR)
    s3, m3, ctrl3 = _status(3), _mask(3), _ctrl(3)
    n = _responses(v3, 0, info_bits=512)
    if n != 1:
        raise ValueError('meet_restart_at_error: a record takes %d bursts, the aim needs one' % n)
    halted = BUS_ERROR | DROP | HALTED
    ops = [(0, 0, [_allow(0x08), _hold(3)]),
           (0, FIRST - 100, [_berr(3, 1), _sweep_event(0, 3, n, 1, BUS_ERROR, s3, BUS_ERROR, 0),
                             _poll(s3, DROP | HALTED, DROP | HALTED), _w(s3, W1C), _w(ctrl3, 3),
                             _poll(s3, 0, HALTED), _w(m3, 0), _allow(0)])]
    for k, j in enumerate(RESTART_POINTS, start=1):
        lines = [_berr(3, 1), _w(s3, W1C), _sweep_event(0, 3, n, 1, 0, ctrl3, 3, j - SET_AFTER_ERROR)]
        if j <= 0:
            lines += [_poll(s3, DROP, DROP), _wait(2000), _r(s3, halted, STATUS_MASK), _w(ctrl3, 3)]
        lines += [_poll(s3, 0, HALTED), _r(s3, BUS_ERROR | DROP, STATUS_MASK), _r(_prod(3), 0, 0xFFFF),
                  _r(base.stat_reg(3, records.EVT_DROP['bus_error']), k + 1)]
        ops.append((0, FIRST + SPACING * k - 100, lines))
    last = FIRST + SPACING * (len(RESTART_POINTS) + 1)
    ops.append((0, last - 100, [_cover_event(0, 1, 0, 1, 0, RESTART_POINTS[0] - SET_AFTER_ERROR,
                                                      RESTART_POINTS[-1] - SET_AFTER_ERROR), _w(s3, W1C),
                                _w(m3, BUS_ERROR), _release(3), _allow(0x08)]))
    ops.append((0, last + SPACING - 100, [_poll(_prod(3), 1, 0xFFFF), _r(s3, RECORD, STATUS_MASK), _allow(0)]))
    slots = [gen.Slot(0, 3, FIRST + SPACING * k, SHORT_SYMBOLS, 0x08) for k in range(len(RESTART_POINTS) + 2)]
    sends = [base.Transmit(impairment=_impairment(rng)) for _ in slots]
    phase = base.Phase(superframe_symbols=last + 2 * SPACING, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    lost = len(RESTART_POINTS) + 1

    def check(sc, outcomes, back):
        _expect_outcomes('meet_restart_at_error', outcomes, {3: ['record'] * (lost + 1)})
        if len(back.records.get(3, [])) != 1 or back.stats.get((3, records.EVT_DROP['bus_error']), 0) != lost:
            raise ValueError('meet_restart_at_error: the model keeps %d records' % len(back.records.get(3, [])))

    return base.Scenario('meet_restart_at_error', [car], [v3], {3: QPSK_THIRD}, [0], [phase], noise_sigma=sigma,
                         lost_records={3: lost}, late_ops=ops, check=check)


# PLAN WRITES IN THE CLOCK OF A SUPERFRAME STROBE

# The port takes a strobe in clock P, and btp sees it as ddc_sf_pulse in P + 1. A region 2 write with its first
# access clock A raises cfg_btp_valid in A + 1. btp takes a swap request, and checks and carries out an entry
# write, in that first cfg_btp_valid clock, against the banks as they stand before a strobe seen in the same
# clock. Both therefore come ahead of the strobe exactly when A <= P.
STROBE_SEEN = 1                 # ddc_sf_pulse in P + 1
VALID_AFTER_ACCESS = 1          # first cfg_btp_valid in A + 1
SWAP_POINTS = (-2, -1, 0, 1, 2)
SHADOW_POINTS = (-5, -4, -3, -2, -1, 0, 1, 2)
STROBE_SYMBOLS = 3400           # 17,000 clocks per superframe
POINT_START = 200               # VNO 1's slot in a superframe with a point
PLAIN_START = 1250              # VNO 1's slot in the other superframes, and in the bank a point may leave
OTHER_START = 2300              # VNO 2's slot, which stays in its first bank
PLAN_CAP = 4


def _ahead_of_strobe(j):
    return j + VALID_AFTER_ACCESS <= STROBE_SEEN


def _strobe_scenario(name, points, aim, lands, swap_aimed):
    """VNO 1 loads its next plan 400 clocks after every strobe, and each even superframe from 2 on carries one
    write aimed at its strobe. aim(j, new_bank, old_bank) gives the region 2 writes, the aimed one last, and the
    reads that follow it, and lands(j) whether the specification puts that write ahead of the strobe. A point
    superframe uses its new plan (slot at POINT_START, a record) when the write lands, and otherwise the entry
    at PLAIN_START, where nothing is on air ('no detect'). A swap request that misses its strobe is taken at
    the next one with the plain request written after it. RING_PROD and the 'no detect' count of VNO 1 are
    read after each point. VNO 2 has one burst in every superframe from a bank that never swaps."""
    base = _base()
    rng = gen.rng_for(name + '/impairments')
    car = _fast_carrier()
    point_of = {2 * (k + 1): j for k, j in enumerate(points)}
    count = 2 * len(points) + 2

    # rings that hold every record of the run, since nothing consumes them
    ring_log2 = max(4, (count - 1).bit_length())
    v1 = base.Vno(1, ring_base=0x10000000, ring_log2=ring_log2, ring_stride=3, plan_base=0, plan_cap=PLAN_CAP)
    v2 = base.Vno(2, ring_base=0x10200000, ring_log2=ring_log2, ring_stride=3, plan_base=16, plan_cap=PLAN_CAP)
    plans, sends, expected, writes, ops = [], [], [], [], []
    bank, kept, misses = 0, 0, 0
    for n in range(count):
        start = POINT_START if n in point_of else PLAIN_START
        plan = [gen.Slot(0, 1, start, SHORT_SYMBOLS, 0x08), gen.Slot(0, 2, OTHER_START, SHORT_SYMBOLS, 0x08)]
        plans.append(plan)
        sends.append([base.Transmit(impairment=_impairment(rng)) for _ in plan])
        if n not in point_of:
            bank ^= 1
            kept += 1
            expected.append((PLAIN_START, 'record'))
            continue

        # point
        j = point_of[n]
        changes, lines = aim(j, bank ^ 1, bank)
        writes.append((0, n, changes, j, lands(j), lines))
        if lands(j) or not swap_aimed:
            bank ^= 1
        if lands(j):
            kept += 1
            expected.append((POINT_START, 'record'))
        else:
            misses += 1
            expected.append((PLAIN_START, 'no_detect'))
        ops.append((0, (n + 1) * STROBE_SYMBOLS + 40, [
            _poll(_prod(1), kept, 0xFFFF), _r(base.stat_reg(1, records.EVT_DROP['no_detect']), misses)]))
    phase = base.Phase(superframe_symbols=STROBE_SYMBOLS, plans=plans, sends=sends, swap_each=True, swap_vnos=[1])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        seen = {}
        for window, outcome in sorted(outcomes, key=lambda item: (item[0].strobe_clock, item[0].slot)):
            seen.setdefault(window.vno, []).append((window.start, outcome))
        if seen.get(1) != expected:
            raise ValueError('%s: VNO 1 windows %s, the script assumes %s' % (name, seen.get(1), expected))
        if seen.get(2) != [(OTHER_START, 'record')] * count:
            raise ValueError('%s: VNO 2 windows %s' % (name, seen.get(2)))

    return base.Scenario(name, [car], [v1, v2], {3: QPSK_SHORT}, [1], [phase], noise_sigma=sigma, late_ops=ops,
                         strobe_writes=writes, check=check)


def meet_swap_at_strobe():
    """Before each point strobe the swap request for VNO 1's next plan is withdrawn, then written again with its
    first access clock at P + j, for j from -2 to 2. With j <= 0 the strobe takes the request, so PLAN_CTRL
    reads 0, ACTIVE shows the new bank and the superframe uses the new plan. With j >= 1 the request waits
    (PLAN_CTRL reads 1, ACTIVE unchanged) and the superframe runs on the old bank again. j = 0 is the row of
    the specification."""
    base = _base()
    ctrl, status = btp.vno_reg(1, btp.OFS_CTRL), btp.vno_reg(1, btp.OFS_STATUS)

    def aim(j, new_bank, old_bank):
        taken = _ahead_of_strobe(j)
        return ([(ctrl, 0), (ctrl, 1)],
                [_r(base.region(2, ctrl), int(not taken)),
                 _r(base.region(2, status), new_bank if taken else old_bank, 1)])

    return _strobe_scenario('meet_swap_at_strobe', SWAP_POINTS, aim, _ahead_of_strobe, True)


def meet_shadow_at_strobe():
    """Before each point strobe the first entry of VNO 1's new bank is set to a decoy (the plain slot with
    another MCMASK), its low word is staged again with the new slot, and the upper word is written with its
    first access clock at P + j, for j from -5 to 2. For j <= 0 the write is carried out, the entry reads back
    new and the superframe uses it. For j >= 1 the strobe has already made the bank active, so the write is
    refused with PSLVERR, the entry keeps the decoy and the superframe uses that. j = 0 is the row of the
    specification."""
    base = _base()
    status = btp.vno_reg(1, btp.OFS_STATUS)
    new = btp.entry_word(0, POINT_START, SHORT_SYMBOLS, 0x08)
    decoy = btp.entry_word(0, PLAIN_START, SHORT_SYMBOLS, 0x88)

    def aim(j, new_bank, old_bank):
        entry = new_bank * PLAN_CAP
        low, high = btp.plan_lo(entry), btp.plan_hi(entry)
        kept = new if _ahead_of_strobe(j) else decoy
        return ([(low, decoy & 0xFFFFFFFF), (high, decoy >> 32), (low, new & 0xFFFFFFFF), (high, new >> 32)],
                [_r(base.region(2, low), kept & 0xFFFFFFFF), _r(base.region(2, high), kept >> 32),
                 _r(base.region(2, status), new_bank, 1)])

    return _strobe_scenario('meet_shadow_at_strobe', SHADOW_POINTS, aim, _ahead_of_strobe, False)

# STATISTICS READ IN THE CLOCK ITS COUNTER ADDS A RECORD

# Reads of 'record written' aimed from S - 3 to S + 5 of the clock S in which RECORD sets. The counter adds a
# record two or three clocks after its release (datapath note, statistics), and RECORD sets at the release or
# when the counter adds it, so a read up to S must give the count before and a read from S + 4 the count after.
STATS_POINTS = tuple(range(-3, 6))
STATS_BEFORE = 0
STATS_AFTER = 4


def _sweep_read(vno, responses, addr, count, j):
    return 'SWEEPR %x %x %05x %08x %d' % (vno, responses, addr, count, j)


def _read_cover(lo, hi, before, after):
    return 'SWEEPRCOVER %d %d %d %d' % (lo, hi, before, after)


def meet_stats_read_at_record():
    """VNO 2 has one burst per slot and its responses are held. After a calibrating record, each record is
    released against a read of its 'record written' counter with the first access clock at S + j, for j from
    -3 to 5, and a second read follows in the next access. Every read must give the count before the record
    or one more, the second read must not give less than the first, and a read about 50 clocks later must
    give the count after. Across the sweep the reads must agree on one clock from which the count includes
    the record, no later than S + 4 and after S. Records and counters are compared with the model at the end."""
    base = _base()
    rng = gen.rng_for('meet_stats_read_at_record/impairments')
    car = _fast_carrier()
    v2 = base.Vno(2, ring_base=0x10200000, ring_stride=3, plan_base=0, plan_cap=16, irq_mask=RECORD)
    s2 = _status(2)
    counter = base.stat_reg(2, records.EVT_RECORD)
    count = len(STATS_POINTS) + 1
    ops = [(0, 0, [_allow(0x04), _hold(2)]),
           (0, FIRST - 100, [_sweep(2, _responses(v2, 0), s2, RECORD, 0)])]
    for k, j in enumerate(STATS_POINTS, start=1):
        ops.append((0, FIRST + SPACING * k - 100, [_w(s2, W1C), _sweep_read(2, _responses(v2, k), counter, k, j)]))
    ops.append((0, FIRST + SPACING * count - 100,
                [_release(2), _read_cover(STATS_POINTS[0], STATS_POINTS[-1], STATS_BEFORE, STATS_AFTER),
                 _r(counter, count), _wi(s2, RECORD, 0x04, 0)]))
    slots = [gen.Slot(0, 2, FIRST + SPACING * k, SHORT_SYMBOLS, 0x08) for k in range(count)]
    sends = [base.Transmit(impairment=_impairment(rng)) for _ in slots]
    phase = base.Phase(superframe_symbols=SPACING * count + 400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('meet_stats_read_at_record', outcomes, {2: ['record'] * count})
        if back.stats.get((2, records.EVT_RECORD), 0) != count:
            raise ValueError('meet_stats_read_at_record: the model counts %d records'
                             % back.stats.get((2, records.EVT_RECORD), 0))

    return base.Scenario('meet_stats_read_at_record', [car], [v2], {3: QPSK_SHORT}, [1], [phase],
                         noise_sigma=sigma, late_ops=ops, check=check)


# AXI_STOP IN THE CLOCK A BURST FIRST ASSERTS AWVALID

REG_CTRL = 0x004
REG_STATUS = 0x008
AXI_IDLE = 1
# Aims relative to the clock A of the first AWVALID, which the testbench sees on the port. A stop before A
# may find the burst built or not, and either is accepted.
STOP_POINTS = (-1, 0, 1, 2)
PAIR = 4000                 # symbols from one pair of slots to the next, so each stop meets a quiet buffer port
QUIET = 3000                # clocks in which the stop alone holds back a record


def _stop_at(vno, addr, data, j):
    return 'STOPAW %x %05x %08x %d' % (vno, addr, data, j)


def meet_axi_stop_at_awvalid():
    """VNO 1 writes one-burst records (the rate 1/3 code) into a ring of two entries, and each pair of slots
    brings two codewords that wait for ring room. A RING_CONS write gives the first of them an entry, and
    CTRL.AXI_STOP is written with its first access clock at A + j of the clock A in which that record's burst
    first asserts AWVALID, for j from -1 to 2. The first pair after the initial records calibrates the
    distance from the RING_CONS write to A and writes no stop.

    A burst that started must complete with all its beats, and no other burst may start. AXI_IDLE reads 0
    while its response is held and 1 after it. A second RING_CONS write then gives the other codeword room,
    and no burst may start for 3,000 clocks, with AXI_IDLE set, until AXI_STOP is cleared and the record goes
    out. Every record and counter is compared with the model, which sees neither the stop nor the small
    ring (it is given 16 entries)."""
    base = _base()
    rng = gen.rng_for('meet_axi_stop_at_awvalid/impairments')
    car = _fast_carrier()
    v1 = base.Vno(1, ring_base=0x10000000, ring_log2=4, ring_stride=3, plan_base=0, plan_cap=32, irq_mask=0)
    ring, late_writes = _two_entry_ring(v1)
    for seq in range(2 * (len(STOP_POINTS) + 2)):
        n = _responses(ring, seq, info_bits=512)
        if n != 1:
            raise ValueError('meet_axi_stop_at_awvalid: record %d takes %d bursts, the aim needs one' % (seq, n))
    pairs = len(STOP_POINTS) + 2
    starts = []
    for p in range(pairs):
        starts += [FIRST + PAIR * p, FIRST + PAIR * p + SPACING]
    count = len(starts)

    ops = [(0, 0, [_allow(0)]),
           (0, starts[1] + AFTER_END, [_poll(_prod(1), 2, 0xFFFF)]),
           (0, starts[3] + AFTER_END, [_stop_at(1, _cons(1), 1, 0), _poll(_prod(1), 3, 0xFFFF),
                                       _w(_cons(1), 2), _poll(_prod(1), 4, 0xFFFF)])]
    for p, j in enumerate(STOP_POINTS, start=2):
        first = 2 * p
        lines = [_stop_at(1, _cons(1), first - 1, j), _w(_cons(1), first), 'AWQUIET %x' % QUIET,
                 _r(REG_STATUS, AXI_IDLE, AXI_IDLE)]
        if j >= 0:
            lines.append(_r(_prod(1), first + 1, 0xFFFF))
        lines += [_w(REG_CTRL, 0), _poll(_prod(1), first + 2, 0xFFFF)]
        ops.append((0, starts[2 * p + 1] + AFTER_END, lines))
    ops.append((0, starts[-1] + AFTER_END + 1000, ['STOPCOVER 0 %d' % STOP_POINTS[-1], _r(REG_CTRL, 0),
                                                   _r(base.stat_reg(1, records.EVT_RECORD), count)]))
    slots = [gen.Slot(0, 1, start, SHORT_SYMBOLS, 0x08) for start in starts]
    sends = [base.Transmit(impairment=_impairment(rng)) for _ in slots]
    phase = base.Phase(superframe_symbols=starts[-1] + AFTER_END + 1400, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    def check(sc, outcomes, back):
        _expect_outcomes('meet_axi_stop_at_awvalid', outcomes, {1: ['record'] * count})
        ring_lines = back.rings[1]
        if len(ring_lines) != 2 or ring_lines[1][2] != ring.ring_log2 or ring_lines[1][0] != 0:
            raise ValueError('meet_axi_stop_at_awvalid: the model does not take every record into the ring of two '
                             'entries')

    return base.Scenario('meet_axi_stop_at_awvalid', [car], [v1], {3: QPSK_THIRD}, [0], [phase],
                         noise_sigma=sigma, late_writes=late_writes, late_ops=ops, check=check)


SCENARIOS = {
    'meet_cons_at_prod': meet_cons_at_prod,
    'meet_disable_at_release': meet_disable_at_release,
    'meet_restart_at_error': meet_restart_at_error,
    'meet_swap_at_strobe': meet_swap_at_strobe,
    'meet_shadow_at_strobe': meet_shadow_at_strobe,
    'meet_stats_read_at_record': meet_stats_read_at_record,
    'meet_axi_stop_at_awvalid': meet_axi_stop_at_awvalid,
}
