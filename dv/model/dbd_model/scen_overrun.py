"""Top-level scenario at the edge of det's overwritten-word check for acquisition windows.

acq_overrun_edge  0.25 Msym/s carriers whose regions are one word shorter than a window span, or exactly a span,
                  so a window has lost its oldest span word, and only that word, once its span is written, or
                  loses nothing before the engine has read it
"""
from . import channel, det, gen, records

APSK16_SHORT = (1 << 16) | (91 << 6) | (3 << 2) | 2    # 16APSK, n1536_r3_4

EDGE_RATE = 0.25e6          # 640 clocks between the words of a carrier
EDGE_HALFWIDTH = 2
# (L0, region one word short of the span) per carrier
EDGE_CARRIERS = ((32, True), (32, False), (64, True), (64, False))
EMPTY_START = 40            # symbols; the empty window of every carrier
BURST_START = 141           # symbols, odd, so the spans of a carrier start in different lanes of a word
STAGGER = 8                 # symbols between carriers, so the engine never has two windows ready at once
EMPTY_SLOT = 60
BURST_SLOT = 520            # the 16APSK N = 1,536 burst is 472 symbols at L0 = 32 and 504 at L0 = 64


def span_words(l0, win):
    """Words of a window span, 2 L0 + 4W + 1 samples, which is L0/2 + W + 1 words at any alignment for an even L0."""
    return l0 // 2 + win + 1


def _check_edge(sc, outcomes, back):
    """Short regions overrun with the oldest word lost alone, exact ones detect or miss with nothing lost."""
    from .scenario import ENGINE_MARGIN  # scenario imports this module
    log = {entry[1]: entry for entry in sc.engine_log}
    errors = []
    for car in sc.carriers:
        # the span covers the same number of words at every alignment of s0
        words = {s1 // 4 - s0 // 4 + 1 for s0, s1 in (det.span(p0, car.l0, EDGE_HALFWIDTH) for p0 in range(8, 12))}
        short = EDGE_CARRIERS[car.index][1]
        if words != {sc.region_words[car.index] + (1 if short else 0)}:
            errors.append('carrier %d: spans of %s words against a region of %d' % (
                car.index, sorted(words), sc.region_words[car.index]))
    for w, outcome in outcomes:
        present = w.start >= BURST_START
        short = EDGE_CARRIERS[w.car][1]
        if short:
            expected = 'overrun'
        else:
            expected = 'record' if present else 'no_detect'
        c, _, ready, start, end, lost, ran_over, after = log[id(w)]
        if short:
            # the write that completes the span takes the oldest word, and the next word survives the engine
            spare = after[0] - end[1]
            sure = lost[0] <= ready[0] and lost[1] <= ready[1] and spare >= ENGINE_MARGIN
        else:
            spare = lost[0] - end[1]
            sure = lost[0] > ready[1] and spare >= ENGINE_MARGIN
        print('acq_overrun_edge model: carrier %d %s, span ready %d..%d, engine %d..%d, oldest word lost %d..%d, '
              'next word lost %d..%d, %d clocks spare, %s' % (
                  c, 'empty' if not present else 'burst', ready[0], ready[1], start[0], end[1], lost[0], lost[1],
                  after[0], after[1], spare, outcome))
        if outcome != expected or not sure:
            errors.append('carrier %d slot %d: %s, expected %s%s' % (
                w.car, w.slot, outcome, expected, '' if sure else ', not clear of the engine clocks'))
    if len(outcomes) != 2 * len(EDGE_CARRIERS):
        errors.append('%d windows, expected %d' % (len(outcomes), 2 * len(EDGE_CARRIERS)))
    failed = sum(not rec.crc_ok for recs in back.records.values() for rec in recs)
    if failed:
        errors.append('%d records fail their CRC' % failed)
    for v in sc.vnos:
        opened = back.stats.get((v.index, records.EVT_WINDOW), 0)
        ended = sum(back.stats.get((v.index, k), 0) for k in list(records.EVT_DROP.values()) + [records.EVT_RECORD])
        if opened != ended:
            errors.append('VNO %d opens %d windows and ends %d' % (v.index, opened, ended))
    if errors:
        raise ValueError('acq_overrun_edge: ' + '; '.join(errors))


def acq_overrun_edge():
    """Four 0.25 Msym/s carriers with W = 2, two at L0 = 32 (span of 19 words) and two at L0 = 64 (35 words).
    Carriers 0 and 2 have a region one word shorter than the span, so the write that completes a span also
    overwrites its oldest word and no other. The engine picks such a window as partly overwritten, and the next
    word is lost only 640 clocks later, so the engine meets exactly one overwritten word, the last it reads, and
    the window overruns. Carriers 1 and 3 have a region of exactly one span, so the oldest word is lost 640
    clocks after the span is written, which is more than twice the engine's clocks for the window at the
    specified figure, and their windows end as a record (burst) or 'no detect' (empty). Each carrier has an empty
    window and then a window with a 16APSK burst, and the carriers are 8 symbols apart, so the engine takes every
    window alone."""
    from .scenario import Phase, Scenario, Transmit, Vno  # scenario imports this module
    rng = gen.rng_for('acq_overrun_edge/impairments')
    level = 3000.0
    centres = (-24e6, -8e6, 8e6, 24e6)
    carriers = [gen.Carrier(index=c, rate=EDGE_RATE, centre=centres[c], rolloff=c % 3, uwsel=c & 3, l0=l0, win=16,
                            loop=0xA5, amplitude=level, halfwidth=EDGE_HALFWIDTH)
                for c, (l0, _) in enumerate(EDGE_CARRIERS)]
    regions = {c: span_words(l0, EDGE_HALFWIDTH) - (1 if short else 0) for c, (l0, short) in enumerate(EDGE_CARRIERS)}
    vnos = [Vno(v, ring_base=0x10000000 + 0x100000 * v, ring_stride=3, plan_base=8 * v, plan_cap=4)
            for v in range(len(EDGE_CARRIERS))]

    # an empty window, then one with a burst, each carrier in its own VNO
    slots, sends = [], []
    for c in range(len(EDGE_CARRIERS)):
        slots.append(gen.Slot(c, c, EMPTY_START + STAGGER * c, EMPTY_SLOT, 0x04))
        sends.append(Transmit(present=False))
        slots.append(gen.Slot(c, c, BURST_START + STAGGER * c, BURST_SLOT, 0x04))
        sends.append(Transmit(modcod_index=2, impairment=channel.Impairment(
            esno_db=20.0, freq_hz=float(rng.uniform(-300, 300)), phase=float(rng.uniform(0, 6.28)),
            timing=float(rng.uniform(-0.3, 0.3)))))
    superframe = BURST_START + STAGGER * len(EDGE_CARRIERS) + BURST_SLOT + 40
    phase = Phase(superframe_symbols=superframe, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(14.0, level, EDGE_RATE)
    return Scenario('acq_overrun_edge', carriers, vnos, {2: APSK16_SHORT}, [3], [phase], noise_sigma=sigma,
                    region_words=regions, engine_schedule=True, check=_check_edge)


SCENARIOS = {
    'acq_overrun_edge': acq_overrun_edge,
}
