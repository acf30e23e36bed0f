import numpy as np

from . import channel, codes, gen, ldpc

APSK16_R34 = (1 << 16) | (91 << 6) | (3 << 2) | 2     # 16APSK, n1536_r3_4
APSK16_R13 = (1 << 16) | (91 << 6) | (0 << 2) | 2     # 16APSK, n1536_r1_3
BURST_SYMBOLS = 64 + 32 + 384 + 24                      # L0 = 64, N = 1536 on 16APSK
SLOT_SYMBOLS = BURST_SYMBOLS + 16
MEAN_ITERATIONS_MAX = 6.0
SUPERFRAMES = 4                 # det markers are kept per 2-bit superframe number

# THROUGHPUT
THROUGHPUT_ESNO = 12.5
THROUGHPUT_SLOTS = 12           # per carrier and superframe

# ISOLATION
VNO_A = 2
VNO_B = 5
CAP_A = 20
CAP_B = 30
WINDOW = 160000
STEP = 1000
TOLERANCE_PCT = 10
RATE_A = 4.25e6
RATE_B = 1.7e6
ISOLATION_L0 = 32
ISOLATION_SLOT = 32 + 32 + 384 + 24 + 16        # L0 = 32, N = 1536 on 16APSK, 16 guard symbols
B_SLOTS = 6                     # per carrier and superframe, 15 of A's take as long
ESNO_A = 3.0
ESNO_B_SHARE = 4.5
ESNO_B_CLEAN = 9.0


def _impairment(rng, esno):
    return channel.Impairment(esno_db=esno, freq_hz=float(rng.uniform(-3000, 3000)), phase=float(rng.uniform(0, 6.28)),
                              timing=float(rng.uniform(-0.3, 0.3)))


def _check_throughput(sc, outcomes, back):
    lost = [(w.vno, w.car, w.sfn, w.slot, outcome) for w, outcome in outcomes if outcome != 'record']
    if lost:
        raise ValueError('throughput: model loses bursts %s' % lost[:8])
    iterations = [rec.iterations for recs in back.records.values() for rec in recs]
    mean = float(np.mean(iterations))
    crc_fail = sum(not rec.crc_ok for recs in back.records.values() for rec in recs)
    print('throughput model: %d records, mean iterations %.2f, %d CRC failures' % (len(iterations), mean, crc_fail))
    if mean > MEAN_ITERATIONS_MAX:
        raise ValueError('throughput: model averages %.2f iterations, above %.0f' % (mean, MEAN_ITERATIONS_MAX))


def target_throughput():
    """Eight 3 Msym/s carriers, 16APSK rate 3/4 N = 1536 bursts of 504 symbols in back-to-back slots of 520.
    Carriers 0 to 3 are aligned, 4 to 7 staggered by odd eighths of a slot."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('target_throughput/impairments')
    level = 2500.0
    carriers = [gen.Carrier(index=c, rate=3e6, centre=-28e6 + 8e6 * c, rolloff=1, uwsel=c & 3, l0=64, win=16,
                            loop=0xA5, amplitude=level) for c in range(8)]
    per_superframe = THROUGHPUT_SLOTS
    vnos = [Vno(v, quota=8, ring_base=0x10000000 + 0x100000 * v, ring_log2=8, ring_stride=4,
                plan_base=2 * per_superframe * v, plan_cap=per_superframe) for v in range(8)]
    offsets = [8, 8, 8, 8] + [8 + 65 * (2 * k + 1) for k in range(4)]
    slots = [gen.Slot(c, c, offsets[c] + SLOT_SYMBOLS * k, 512, 0x20) for c in range(8) for k in range(per_superframe)]
    sends = [[Transmit(modcod_index=5, impairment=_impairment(rng, THROUGHPUT_ESNO)) for _ in slots]
             for _ in range(SUPERFRAMES)]
    phase = Phase(superframe_symbols=per_superframe * SLOT_SYMBOLS, plans=[slots] * SUPERFRAMES,
                  sends=sends)
    sigma = channel.sigma_for(THROUGHPUT_ESNO, level, 3e6)
    return Scenario('target_throughput', carriers, vnos, {5: APSK16_R34}, [3], [phase], noise_sigma=sigma,
                    target=('throughput', int(round(THROUGHPUT_ESNO * 100))), check=_check_throughput)


def _check_isolation(sc, outcomes, back, clean):
    code = codes.load()[0]
    lost = [(w.car, w.sfn, w.slot, outcome) for w, outcome in outcomes if w.vno == VNO_B and outcome != 'record']
    if lost:
        raise ValueError('isolation: model loses bursts of B %s' % lost[:8])
    a_records = back.records.get(VNO_A, [])
    a_lost = sum(1 for w, outcome in outcomes if w.vno == VNO_A and outcome != 'record')
    below = sum(rec.iterations != CAP_A for rec in a_records)
    if below:
        raise ValueError('isolation: %d of the %d bursts of A stop below the cap' % (below, len(a_records)))
    span = sc.phases[-1].superframe_symbols * len(sc.phases[-1].plans) * max(c.clocks_per_symbol for c in sc.carriers)
    b_records = back.records.get(VNO_B, [])
    offered_a = sum(ldpc.decode_clocks(code, rec.iterations, CAP_A) for rec in a_records) / span
    offered_b = sum(ldpc.decode_clocks(code, rec.iterations, CAP_B) for rec in b_records) / span
    crc_fail = sum(not rec.crc_ok for rec in b_records)
    print('isolation model: A %d records (%d lost), offered %.0f%%; B %d records, mean iterations %.2f, '
          '%d CRC failures, offered %.0f%%' % (len(a_records), a_lost, 100 * offered_a, len(b_records),
                                              np.mean([rec.iterations for rec in b_records]), crc_fail,
                                              100 * offered_b))
    if offered_a <= 1.0:
        raise ValueError('isolation: A offers %.0f%% of the decoder, not above its capacity' % (100 * offered_a))
    if clean and crc_fail:
        raise ValueError('isolation: %d of the %d records of B fail their CRC' % (crc_fail, len(b_records)))
    if not clean and offered_b <= 0.5:
        raise ValueError('isolation: B offers %.0f%% of the decoder, so it cannot stay backlogged' % (100 * offered_b))


def _isolation(name, esno_b, windows):
    """VNO B on carriers 0 to 3 at 1.7 Msym/s and VNO A on carriers 4 to 7 at 4.25 Msym/s, 23.8 Msym/s in all,
    every burst 16APSK rate 1/3 N = 1536 with L0 = 32 (472 symbols in slots of 488), with equal quanta.
    A's bursts arrive far below their threshold and all run to the cap of 20.

    Decoder load: rate 1/3 takes about 115 clocks per iteration, so a codeword costs 2,418 clocks at A's cap
    and 3,568 at B's cap of 30 (the model's decode clocks). Each A carrier sends a burst every 9,186 clocks,
    so A offers 4 x 2,418 / 9,186 = 105% of the decoder. Each B carrier sends one every 22,965 clocks, so B
    offers 4 x 3,568 / 22,965 = 62% if all its bursts reach the cap, and 4 x 844 / 22,965 = 15% if they end
    after 6 iterations. A VNO must offer more than half to stay backlogged. At the 24 Msym/s aggregate, A
    over capacity leaves at most 7.8 Msym/s to B, and B would need about 20 iterations per codeword on
    average to fill its half, which no Es/N0 gives with every CRC passing. The share is therefore measured
    with B mostly at its own cap (target_isolation), and B's no-loss case at an Es/N0 where every codeword
    decodes (target_isolation_no_loss).

    Both quanta are 3,568, the larger cost at a cap, so the deviation bound is 3,568 + 2,418 = 5,986 clocks
    for A and 3,568 + 3,568 = 7,136 for B, inside the 8,000 that 10% of an 80,000-clock share allows."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for(name + '/impairments')
    level = 2500.0
    sigma = channel.sigma_for(esno_b, level, RATE_B)
    level_a = float(channel.amplitude_for(ESNO_A, sigma, RATE_A))
    carriers = [gen.Carrier(index=c, rate=RATE_B, centre=-28e6 + 8e6 * c, rolloff=1, uwsel=c & 3, l0=ISOLATION_L0,
                            win=16, loop=0xA5, amplitude=level) for c in range(4)]
    carriers += [gen.Carrier(index=c, rate=RATE_A, centre=-28e6 + 8e6 * c, rolloff=1, uwsel=c & 3, l0=ISOLATION_L0,
                             win=16, loop=0xA5, amplitude=level_a) for c in range(4, 8)]

    # carriers of each VNO a quarter slot apart, so B's demap ends are 5,741 clocks apart
    a_slots = int(round(B_SLOTS * RATE_A / RATE_B))
    length = ISOLATION_SLOT - 8
    slots = []
    for c in range(4):
        slots += [gen.Slot(c, VNO_B, 8 + ISOLATION_SLOT // 4 * c + ISOLATION_SLOT * k, length, 0x10)
                  for k in range(B_SLOTS)]
    for c in range(4, 8):
        slots += [gen.Slot(c, VNO_A, 8 + ISOLATION_SLOT // 4 * (c - 4) + ISOLATION_SLOT * k, length, 0x10)
                  for k in range(a_slots)]
    # each VNO's bank in due order, because btp holds a head entry until it is due
    slots.sort(key=lambda s: (s.vno, s.start))
    esno = {VNO_A: ESNO_A, VNO_B: esno_b}
    sends = [[Transmit(modcod_index=4, impairment=_impairment(rng, esno[s.vno])) for s in slots]
             for _ in range(SUPERFRAMES)]

    # equal quanta of at least the cost of either VNO's codeword at its cap
    code = codes.load()[0]
    quantum = max(ldpc.cap_cost(code, CAP_A), ldpc.cap_cost(code, CAP_B))
    vnos = [Vno(VNO_A, quota=20, quantum=quantum, icap=CAP_A, ring_base=0x10000000, ring_log2=9, ring_stride=4,
                plan_base=0, plan_cap=64),
            Vno(VNO_B, quota=40, quantum=quantum, icap=CAP_B, ring_base=0x10100000, ring_log2=9, ring_stride=4,
                plan_base=128, plan_cap=64)]
    phase = Phase(superframe_symbols=B_SLOTS * ISOLATION_SLOT, plans=[slots] * SUPERFRAMES, sends=sends)
    # headers at 3 dB after a 32-symbol preamble see a few hard-decision errors, so the distance limit is the widest
    return Scenario(name, carriers, vnos, {4: APSK16_R13}, [0], [phase], noise_sigma=sigma, dmax=7,
                    unchecked=[VNO_A], target=('isolation', VNO_A, VNO_B, WINDOW, STEP, TOLERANCE_PCT, CAP_A, windows),
                    check=lambda sc, outcomes, back: _check_isolation(sc, outcomes, back, windows == 0))


def target_isolation():
    """B below its threshold, where most of its codewords run to the cap of 30 and fail their CRC, so that it
    offers more than half the decoder and stays backlogged. Every 160,000-clock window with both VNOs
    backlogged is measured, and at least two disjoint ones must occur."""
    return _isolation('target_isolation', ESNO_B_SHARE, 2)


def target_isolation_no_loss():
    """B well above its threshold, so that every codeword decodes in a few iterations, at its full load beside
    A's overload. B is not backlogged for long, so no window is required."""
    return _isolation('target_isolation_no_loss', ESNO_B_CLEAN, 0)


SCENARIOS = {
    'target_throughput': target_throughput,
    'target_isolation': target_isolation,
    'target_isolation_no_loss': target_isolation_no_loss,
}
