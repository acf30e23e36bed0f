import argparse
import heapq
import json
import os
import sys

from . import det, ldpc, records
from . import scenario as top

# margins of the checks, in clocks
QUEUE_MARGIN = 400          # a window arriving this close to a queued window leaving may meet a full queue
ENABLE_MARGIN = 2000        # a VNO enable write this close to an admission may or may not be seen by it
ERROR_REACH = 40000         # an error response can drop codewords that finished demapping this long before it
POLL_MARGIN = 600           # page polls searched either side of a refused admission
REQUEST_REACH = 60000       # clocks between a model header and the admission request that matches it
SCHEDULING_GAP = 16         # clocks from one decode end to the next dispatch, at most, per dispatch
QUIET_AFTER_HOLD = 20000    # the wait bound is not checked this long after AXI stop, or held responses of the VNO
PULSE_COVER = (-40, 10)     # clocks from the engine's DETECT in which a sweep of carrier pulses must hold EN low

# Outcomes: the drop counter (None for a record or an unmodelled reset), window opened, burst detected.
OUTCOMES = {
    'record': (None, 1, 1),
    'bus_error': ('bus_error', 1, 1),
    'flushed': ('flushed', 1, 1),
    'quota': ('quota', 1, 1),
    'overrun_admitted': ('overrun', 1, 1),
    'overrun_detected': ('overrun', 1, 1),
    'overrun_window': ('overrun', 1, 0),
    'no_detect': ('no_detect', 1, 0),
    'plan_conflict': ('plan_conflict', 1, 0),
    'plan_conflict_refused': ('plan_conflict', 0, 0),
    'header_error': ('header_error', 1, 1),
    'header_mismatch': ('header_mismatch', 1, 1),
    'carrier_disabled_refused': ('carrier_disabled', 0, 0),
    'carrier_disabled_window': ('carrier_disabled', 1, 0),
    'carrier_disabled_detected': ('carrier_disabled', 1, 1),
    'reset': (None, 0, 0),
}
DISABLED_ENDS = {'carrier_disabled_refused', 'carrier_disabled_window', 'carrier_disabled_detected',
                 'overrun_admitted'}
HEADER_EVENTS = {records.EVT_DROP['header_error']: 'header_error',
                 records.EVT_DROP['header_mismatch']: 'header_mismatch'}


# PREDICTION

def phase_controls(sc, number, strobes):
    """Late accesses of one phase at their ADC clocks, as BackEnd keeps them."""
    symbol_clocks = max(c.clocks_per_symbol for c in sc.carriers)
    controls = []
    for index, after, addr, data in sc.late_writes:
        if index == number:
            controls.append((strobes[0] + int(after * symbol_clocks), 'write', addr, data, None))
    for index, after, vno, responses in sc.bus_errors:
        if index == number:
            controls.append((strobes[0] + int(after * symbol_clocks), 'berr', vno, responses, None))
    for index, after, vno, clocks in sc.stalls:
        if index == number:
            controls.append((strobes[0] + int(after * symbol_clocks), 'stall', vno, clocks, None))
    return sorted(controls, key=lambda item: item[0])


def carrier_spans(sc, controls):
    """Per carrier, the (disable, enable) clocks of the late CAR_CTRL writes."""
    spans = {}
    for car in sc.carriers:
        off = None
        for clock, kind, addr, data, _ in controls:
            if kind != 'write' or addr != top.car_reg(car.index, top.CAR_CTRL):
                continue
            if not data & 1 and off is None:
                off = clock
            elif data & 1 and off is not None:
                spans.setdefault(car.index, []).append((off, clock))
                off = None
        if off is not None:
            spans.setdefault(car.index, []).append((off, None))
    return spans


def detect_windows(sc, front, back, plan_windows, strobe_times, uw_table, end_clock, spans=None, epochs=None):
    """det on every window in plan order per carrier, with outcomes that depend on queue timing left open.

    epochs holds per carrier {enable clock: front end} of the enables whose epoch is known (carrier pulses), and a
    window that reaches det after one of them is taken on that epoch."""
    carriers = {c.index: c for c in sc.carriers}
    per_carrier = {}
    for vno_windows in plan_windows:
        for w in vno_windows:
            per_carrier.setdefault(w.car, []).append(w)
    entries = []
    detected = []
    for c, windows in per_carrier.items():
        car = carriers[c]
        win = top.search_halfwidth(car)
        fdelay = top.filter_delay_samples(car)
        store, markers, clock_of = front[c]
        end_previous = None
        queued = []
        epoch_start = None
        for w in sorted(windows, key=lambda item: (item.strobe_clock, item.due, item.slot)):
            number = top.superframe_index(w, strobe_times)
            entry = {'car': c, 'vno': w.vno, 'slot': w.slot, 'sfn': w.sfn, 'number': number, 'ooo': w.ooo,
                     'sftime': strobe_times[number], 'allowed': []}
            entries.append(entry)
            heard = w.strobe_clock + w.start * car.clocks_per_symbol + (car.l0 + 32) * car.clocks_per_symbol
            entry['heard'] = int(heard)
            entry['issue'] = int(w.strobe_clock + max(w.due, 1) + 1)

            # a window that reaches det while its carrier is disabled is refused there
            meets = [(off, on) for off, on in (spans or {}).get(c, [])
                     if off - top.TIMING_MARGIN < entry['issue'] and (on is None or entry['issue'] < on)]
            if meets:
                off, on = meets[0]
                entry['disabled'] = True
                entry['allowed'] += ['carrier_disabled_refused', 'carrier_disabled_window']
                if entry['issue'] > off + top.TIMING_MARGIN and (on is None or entry['issue'] < on - top.TIMING_MARGIN):
                    continue
            enables = [on for off, on in (spans or {}).get(c, [])
                       if on is not None and entry['issue'] >= on - top.TIMING_MARGIN]
            if enables:
                on = max(enables)
                epoch = (epochs or {}).get(c, {}).get(on)
                if epoch is None or entry['issue'] < on + top.TIMING_MARGIN:
                    raise ValueError('carrier %d slot %d: a window after a carrier enable is not modelled' % (
                        c, w.slot))
                if on != epoch_start:
                    # E(c) is unset and the queue emptied by the disable
                    epoch_start = on
                    store, markers, clock_of = epoch
                    end_previous = None
                    queued = []
                if number not in markers:
                    # the strobe came before the enable, so the marker entry is missed
                    entry['allowed'].append('carrier_disabled_window')
                    continue
            # a slot that the reset cuts may still hold a short burst that ends before it
            last_sample = (w.strobe_clock + (w.start + w.len + win) * car.clocks_per_symbol
                           + top.pipeline_delay(car) + top.LEAD_MARGIN)
            if number not in markers:
                entry['allowed'] = ['reset']
                continue
            entry['cut'] = last_sample > end_clock
            p0 = det.nominal_position(markers[number], w.start, fdelay)
            s0 = p0 - 2 * win - 1

            arrival = w.strobe_clock + max(w.due, 1) + 1
            close = any(abs(leave - arrival) < QUEUE_MARGIN for leave in queued)
            if sum(1 for leave in queued if leave > arrival) >= det.QUEUE_DEPTH:
                entry['allowed'] = ['plan_conflict_refused']
                continue
            if close:
                entry['allowed'].append('plan_conflict_refused')
            queued.append(max([arrival, clock_of(det.span(p0, car.l0, win)[1] + 1)] + queued[-1:]))
            if c in sc.region_words:
                entry['allowed'].append('overrun_window')
            if end_previous is not None and s0 < end_previous:
                entry['allowed'].append('plan_conflict')
                continue
            if det.span(p0, car.l0, win)[0] < 0:
                entry['allowed'].append('overrun_window')
                continue
            try:
                acq = det.acquire(store.ri, store.rq, p0, car.l0, win, uw_table[car.uwsel], sc.eta)
                if not acq.detect:
                    entry['allowed'].append('no_detect')
                    continue
                end_previous = acq.n_det + 2 * car.l0
                window = det.Window(c, w.vno, w.slot, w.start, w.len, w.mcmask, w.sfn)
                track = det.Track(store.ri, store.rq, acq.pos0, car.l0, car.loop)
                burst = det.Burst(window, acq, car.l0, uw_table[car.uwsel], strobe_times[number], track)
                det.collect(burst)
            except (IndexError, ValueError):
                if not entry['cut']:
                    raise
                entry['allowed'] = ['reset']
                continue
            detected.append((c, w, burst, store, clock_of, entry))
    return entries, detected


def admission_overruns(sc, detected, regions):
    """Keys of detected bursts whose payload surely or possibly overruns, and of those whose preamble may."""
    carriers = {c.index: c for c in sc.carriers}
    chain = []
    for key, (c, w, burst, store, clock_of, _) in enumerate(detected):
        chain.append((clock_of((burst.track.positions[-1] >> 16) + 3), key))
    chain.sort()
    credits = [0, 0]
    det_free = engine_free = resend_free = 0
    sure, possible, collect = set(), set(), set()
    for header_end, key in chain:
        c, w, burst, store, clock_of, _ = detected[key]
        l0 = carriers[c].l0
        run_start = max(header_end, heapq.heappop(credits), det_free)
        det_free = run_start + l0
        done = max(run_start + l0, engine_free) + top.estimate_clocks(l0)
        engine_free = done
        resend_free = max(done, resend_free) + 6 + l0
        heapq.heappush(credits, resend_free + 1)
        admit_low = done + 6 + l0 + 32
        admit_high = admit_low + 32 + top.ADMIT_SLACK
        size = regions[c][1]

        def overwritten(n):
            newer = 4 * (n // 4 + size) + 3
            return clock_of(newer + 1) if newer + 1 < store.count else None

        payload_lost = overwritten((burst.track.pos >> 16) - 2)
        win = top.search_halfwidth(carriers[c])
        span_end = clock_of(det.span(burst.acq.n_det - burst.acq.tau, l0, win)[1] + 1)
        engine = 2 * l0 + 4 * win + 30
        collect_lost = overwritten((burst.acq.pos0 >> 16) - 2)
        if collect_lost is not None and collect_lost < span_end + engine + top.TIMING_MARGIN:
            collect.add(key)
        if payload_lost is not None and payload_lost + top.TIMING_MARGIN <= admit_low:
            sure.add(key)
        elif payload_lost is not None and payload_lost < admit_high + 4 * top.TIMING_MARGIN:
            possible.add(key)
    return sure, possible, collect


def pulse_epochs(sc, number, phase, adc_i, adc_q, strobes, end_valid, spans, back):
    """Adds the carrier pulses of a phase to spans and returns the front end of the epoch each one starts.

    An epoch is run to two superframes past the next pulse, which covers every burst of a window that reaches
    det before that pulse."""
    period = phase.superframe_symbols * max(c.clocks_per_symbol for c in sc.carriers)
    pulses = sorted(top.pulse_clocks(sc, number, strobes))
    epochs = {}
    for k, (off, on, c) in enumerate(pulses):
        spans.setdefault(c, []).append((off, on))
        spans[c].sort()
        later = [other for other, _, car in pulses[k + 1:] if car == c]
        last = end_valid if not later else min(end_valid, int(later[0] + 2 * period))
        car = next(car for car in sc.carriers if car.index == c)
        epochs.setdefault(c, {})[on] = top.carrier_epoch(car, adc_i, adc_q, on, last, strobes, back.stages)
    return epochs


def pulse_sweep(sc, number, strobes, entries):
    """Each carrier pulse of a phase with the strobe lines of its superframe and the one before, and the VNO of
    the carrier's window there, whose DETECT places the pulse against the engine's result."""
    sweep = []
    for index, n, c, j, clocks in sc.carrier_pulses:
        if index != number:
            continue
        vnos = sorted({e['vno'] for e in entries if e['car'] == c and e['number'] == n - 1})
        if n < 1 or len(vnos) != 1:
            raise ValueError('carrier %d pulse in superframe %d needs one VNO on the carrier in the superframe before'
                             % (c, n))
        sweep.append({'car': c, 'vno': vnos[0], 'strobe': strobes[n], 'reference': strobes[n - 1], 'j': j,
                      'clocks': clocks})
    return sweep


def meet_disable(entry, spans):
    """Outcomes of a burst whose carrier is disabled while it is in flight.

    Before its PRE run det drops the window or the detected burst as 'carrier disabled'. Once admitted, the
    payload ends with END ABORT, which counts as an overrun. A burst that ends well before the disable keeps
    the outcomes it has.
    """
    if 'disabled' in entry:
        return
    offs = [off for off, _ in spans if off > entry['issue'] - top.TIMING_MARGIN]
    if not offs:
        return
    off = min(offs)
    end = entry.get('finish', entry['heard'] + top.HEADER_LATENCY)
    if off > end + top.TIMING_MARGIN:
        return
    entry['disabled'] = True
    if off > end - top.TIMING_MARGIN:
        entry['allowed'] += ['carrier_disabled_window', 'carrier_disabled_detected', 'overrun_admitted']
        return
    entry['allowed'] = [o for o in entry['allowed'] if o != 'record']
    if off < entry['heard'] + top.TIMING_MARGIN:
        entry['allowed'] += ['carrier_disabled_window', 'carrier_disabled_detected']
    if off > entry['heard'] - top.TIMING_MARGIN and 'finish' in entry:
        entry['allowed'].append('overrun_admitted')


def control_allowances(entry, controls):
    """Outcomes that the late accesses of the phase make possible for one admitted burst."""
    vno, heard = entry['vno'], entry['heard']
    extra = []
    switches = [(clock, data & 1) for clock, kind, addr, data, _ in controls
                if kind == 'write' and top.vno_of_control(addr) == vno]
    low, high = heard - ENABLE_MARGIN, heard + top.HEADER_LATENCY + ENABLE_MARGIN
    enabled_at_low = ([1] + [en for clock, en in switches if clock <= low])[-1]
    if not enabled_at_low or any(not en and low < clock < high for clock, en in switches):
        extra.append('quota')
    if any(not en and clock > heard - ENABLE_MARGIN for clock, en in switches):
        extra.append('flushed')
    for clock, kind, addr, data, _ in controls:
        # a long codeword on a slow carrier finishes demapping far after its header, so the reach runs from there
        if kind == 'berr' and addr == vno and entry.get('finish', heard) > clock - ERROR_REACH:
            restart = [when for when, kind2, addr2, data2, _ in controls
                       if kind2 == 'write' and top.vno_of_control(addr2) == vno and data2 & 2 and when > clock]
            if not restart or heard < restart[0] + ENABLE_MARGIN:
                extra.append('bus_error')
                break
    return extra


def script_for_checking(sc, script):
    """Late code table writes may be refused or not, and marked ring writes become CONSUME."""
    from .random_traffic import CONSUME_MARK
    late = False
    for number, line in enumerate(script.lines):
        fields = line.split()
        if fields[0] == 'T':
            late = True
        elif fields[0] == 'RST':
            late = False
        elif fields[0] == 'W' and late:
            addr, data = int(fields[1], 16), int(fields[2], 16)
            if addr >> 16 == 5:
                script.lines[number] = 'WX %05x %08x' % (addr, data)
            elif data == CONSUME_MARK and 0x400 <= addr < 0x600 and (addr - 0x400) % 0x40 == top.RING_CONS:
                script.lines[number] = 'CONSUME %x' % ((addr - 0x400) // 0x40)


class BackEnd(top.BackEnd):
    """The back end of the model, with MODCOD writes taken at the header clock without a margin.

    The scenarios keep the headers of a rewritten entry away from the write, so the margin would only
    refuse writes of entries that the header does not use.
    """

    def modcod_table_at(self, heard):
        for entry in range(8):
            value = self.sc.modcods.get(entry, 0)
            for clock, _, data in self.late_writes(lambda a: a == top.region(4, entry)):
                if clock < heard:
                    value = data
            self.hdr.config_write(entry, value)


def predict(sc, out, layouts, script, adc_i, adc_q, valid, strobe, code_table, uw_table):
    """Receiver of every phase, with the outcomes allowed for each burst, written to check.json."""
    from .random_traffic import MIN_EVENTS
    everything = []
    phases = []
    for number, (phase, plan_model, first_valid, strobes, end_valid) in enumerate(layouts):
        back = BackEnd(sc, code_table)
        controls = phase_controls(sc, number, strobes)
        back.controls = controls
        front = top.front_end(sc, adc_i, adc_q, first_valid, end_valid, strobes, back.stages)
        strobe_times = {n: clock + top.FIRST_TIMESTAMP for n, clock in enumerate(strobes)}
        spans = carrier_spans(sc, controls)
        epochs = pulse_epochs(sc, number, phase, adc_i, adc_q, strobes, end_valid, spans, back)
        entries, detected = detect_windows(sc, front, back, plan_model.windows, strobe_times, uw_table, end_valid,
                                           spans, epochs)
        sure, possible, collect = admission_overruns(sc, detected, top.carrier_regions(sc))
        for key, (c, w, burst, store, clock_of, entry) in enumerate(detected):
            before = dict(back.stats)
            try:
                rec = back.burst(burst, burst.window, [car for car in sc.carriers if car.index == c][0], clock_of)
            except (IndexError, ValueError, KeyError):
                # samples of a cut slot run out before the burst ends
                if not entry['cut']:
                    raise
                entry['allowed'] = ['reset']
                continue
            header_at = back.finished[-1][3] if rec is not None else None
            if rec is None:
                events = [k for k in HEADER_EVENTS if back.stats.get((w.vno, k), 0) != before.get((w.vno, k), 0)]
                entry['allowed'].append(HEADER_EVENTS[events[0]])
            elif key in sure:
                entry['allowed'].append('overrun_admitted')
            else:
                entry['allowed'].append('record')
                if key in possible:
                    entry['allowed'].append('overrun_admitted')
            if key in collect:
                entry['allowed'].append('overrun_detected')
            if c in sc.region_words:
                # a region below the rule does not cover the estimator latency, so any burst may overrun
                entry['allowed'] += ['overrun_detected', 'overrun_admitted']
            if rec is not None:
                entry['heard'] = int(header_at)
                entry['finish'] = int(back.finished[-1][0])
                entry['long'] = rec.long
                entry['code'] = rec.code
                entry['iterations'] = rec.iterations
                entry['crc_ok'] = rec.crc_ok
                entry['clocks'] = rec.clocks
                entry['beats'] = ['%016x' % word for word in records.beats(rec)]
                entry['allowed'] += control_allowances(entry, controls)
        for entry in entries:
            meet_disable(entry, spans.get(entry['car'], []))
            entry['phase'] = number
            entry.pop('cut', None)
            if number + 1 < len(layouts) and 'reset' not in entry['allowed']:
                entry['allowed'].append('reset')
            entry['allowed'] = sorted(set(entry['allowed']))
        if number == len(layouts) - 1:
            # overruns after admission are counted in the run, because their timing is the design's
            planned = sum(1 for entry in entries if entry.get('disabled'))
            print('%s model: %d bursts meet a carrier disable, %d surely and %d possibly overrun after admission' % (
                sc.name, planned, len(sure), len(possible)))
            if planned < MIN_EVENTS:
                raise ValueError('%s: %d bursts meet a carrier disable, fewer than %d' % (sc.name, planned, MIN_EVENTS))
        everything += entries
        phases.append({'first_valid': first_valid, 'end_valid': end_valid, 'strobes': strobes,
                       'controls': [list(item[:4]) for item in controls],
                       'pulses': pulse_sweep(sc, number, strobes, entries)})

    # costs of one codeword at each VNO's cap, for the wait bound
    costs = {}
    for v in sc.vnos:
        used = {e['code'] for e in everything if e['vno'] == v.index and 'code' in e}
        costs[v.index] = max([ldpc.cap_cost(code_table[code], v.icap) for code in used] + [0])
    setup = {
        'name': sc.name,
        'minimum_events': MIN_EVENTS,
        'minimum_aborts': MIN_EVENTS if sc.minimum_aborts is None else sc.minimum_aborts,
        'vnos': [{'index': v.index, 'quota': v.quota, 'quantum': v.quantum, 'icap': v.icap, 'cost': costs[v.index],
                  'ring_base': v.ring_base, 'ring_log2': v.ring_log2, 'ring_stride': v.ring_stride}
                 for v in sc.vnos],
        'meta_mask': ['%016x' % m for m in top.META_MASK],
        'codes': {str(index): [code_table[index].base, code_table[index].edges] for index in sc.code_indices},
        'phases': phases,
        'bursts': everything,
    }
    script_for_checking(sc, script)
    sc.unchecked = [v.index for v in sc.vnos]
    holder = top.BackEnd(sc, code_table)
    top.write_files(sc, out, adc_i, adc_q, valid, strobe, script, holder)
    with open(os.path.join(out, 'check.json'), 'w') as handle:
        json.dump(setup, handle)
    outcomes = []
    for entry in everything:
        window = det.Window(entry['car'], entry['vno'], entry['slot'], 0, 0, 0, entry['sfn'])
        outcomes.append((window, '/'.join(entry['allowed'])))
    return outcomes, holder


# LOGS OF THE RUN

class Run:
    """Port and software logs of one simulation, with clocks turned into ADC lines."""

    def __init__(self, folder):
        self.ports = []
        self.software = []
        self.adc0 = None
        self.end = None
        self.drained = None
        with open(os.path.join(folder, 'software.txt')) as handle:
            for line in handle:
                fields = line.split()
                if fields[1] == 'ADC':
                    self.adc0 = int(fields[0])
                elif fields[1] == 'END':
                    self.end = int(fields[0])
                    self.drained = int(fields[2])
                elif fields[1] == 'APB':
                    self.software.append((int(fields[0]), int(fields[2]), int(fields[3], 16), int(fields[4], 16),
                                          int(fields[5])))
        if self.adc0 is None or self.end is None:
            raise SystemExit('FAIL check: software.txt has no ADC start or no END')
        with open(os.path.join(folder, 'ports.txt')) as handle:
            for line in handle:
                fields = line.split()
                self.ports.append((int(fields[0]), fields[1], fields[2:]))

    def line(self, clock):
        return clock - self.adc0

    def clock(self, line):
        return line + self.adc0


class Checker:
    def __init__(self, setup, run):
        self.setup = setup
        self.run = run
        self.errors = []
        self.notes = []
        self.vnos = {v['index']: v for v in setup['vnos']}
        self.bursts = setup['bursts']
        self.last_phase = len(setup['phases']) - 1
        self.mask = [int(m, 16) for m in setup['meta_mask']]
        self.mask[0] &= ~0xFFFF
        self.by_key = {}
        for index, entry in enumerate(self.bursts):
            entry['index'] = index
            key = (entry['vno'], entry['car'], entry['slot'], entry['sftime'])
            if key in self.by_key:
                raise SystemExit('FAIL check: two model bursts share %s' % (key,))
            self.by_key[key] = entry

    def fail(self, text):
        if len(self.errors) < 200:
            print('FAIL check: %s' % text)
        self.errors.append(text)

    # EPOCHS, ACCESSES

    def epochs(self):
        """Clock at which each reset rises, so epoch e runs from starts[e] to starts[e + 1]."""
        starts = [clock for clock, kind, fields in self.run.ports if kind == 'RESET' and fields[0] == '0']
        return starts

    def epoch_of(self, clock):
        starts = self.starts
        return max([e for e, start in enumerate(starts) if start <= clock] + [0])

    def writes(self, addr):
        return [(clock, data) for clock, write, a, data, err in self.run.software if write and a == addr and not err]

    def ctrl_switches(self, vno):
        return [(clock, data) for clock, data in self.writes(top.vno_reg(vno, top.VNO_CTRL))]

    # RECORDS FROM THE AXI PORT

    def axi_records(self):
        """Records per VNO in the order their first burst was addressed, with their responses."""
        found = []
        open_records = {}
        pending = []            # bursts waiting for their data beats
        beats = []
        responses = {v: [] for v in range(8)}
        epoch = -1
        for clock, kind, fields in self.run.ports:
            if kind == 'RESET' and fields[0] == '1':
                epoch += 1
                pending, beats = [], []
                responses = {v: [] for v in range(8)}
                open_records = {}
            elif kind == 'AW':
                pending.append({'clock': clock, 'id': int(fields[0]), 'addr': int(fields[1], 16),
                                'beats': int(fields[2]) + 1, 'data': [], 'resp': None, 'epoch': epoch})
                responses[int(fields[0])].append(pending[-1])
            elif kind == 'WD':
                beats.append(int(fields[0], 16))
            elif kind == 'BR':
                waiting = [b for b in responses[int(fields[0])] if b['resp'] is None]
                if not waiting:
                    self.fail('response for VNO %s with no burst outstanding (clock %d)' % (fields[0], clock))
                    continue
                waiting[0]['resp'] = int(fields[1])
                waiting[0]['resp_clock'] = clock
            # data beats go to bursts in address order
            while pending and len(beats) >= pending[0]['beats']:
                burst = pending.pop(0)
                burst['data'] = beats[:burst['beats']]
                beats = beats[burst['beats']:]
                self.place_burst(burst, open_records, found)
        return found

    def place_burst(self, burst, open_records, found):
        v = burst['id']
        ring = self.vnos.get(v)
        if ring is None:
            self.fail('AXI write of VNO %d, which has no ring' % v)
            return
        stride = 64 * ring['ring_stride']
        offset = burst['addr'] - (ring['ring_base'] & ~0x3F)
        position, within = divmod(offset, stride)
        if offset < 0 or position >= 1 << ring['ring_log2']:
            self.fail('VNO %d write at %x outside its ring' % (v, burst['addr']))
            return
        key = (v, position, burst['epoch'])
        if within == 0:
            record = {'vno': v, 'position': position, 'bursts': [burst], 'clock': burst['clock'],
                      'epoch': burst['epoch']}
            open_records[key] = record
            found.append(record)
        else:
            record = open_records.get(key)
            expected = None if record is None else (record['bursts'][-1]['addr'] + 8 * record['bursts'][-1]['beats'])
            if record is None or expected != burst['addr']:
                self.fail('VNO %d burst at %x does not continue a record' % (v, burst['addr']))
                return
            record['bursts'].append(burst)

    def halted_records(self, found):
        """Records of a VNO from its error response to the next RESTART are bad whatever their own responses.

        Only one of them may exist, the record started before the halt with the one that took the error.
        """
        for v in self.vnos:
            for epoch in range(len(self.starts)):
                own = [r for r in found if r['vno'] == v and r['epoch'] == epoch]
                restarts = [clock for clock, data in self.ctrl_switches(v)
                            if data & 2 and self.epoch_of(clock) == epoch]
                index = 0
                while index < len(own):
                    failing = own[index]
                    errors = [burst['resp_clock'] for burst in failing['bursts'] if burst['resp']]
                    if not errors:
                        index += 1
                        continue
                    halt = min(errors)
                    restart = min([clock for clock in restarts if clock > halt] + [float('inf')])
                    later = [r for r in own[index + 1:] if r['clock'] < restart]
                    for record in later:
                        record['halted'] = halt
                    older = [burst.get('resp_clock', float('inf')) for r in own[:index] for burst in r['bursts']]
                    index += 1 + len(later)
                    if not later:
                        continue

                    # two records started and not released at most, and no burst built after the halt
                    first = later[0]
                    reasons = []
                    if older and max(older) > first['clock']:
                        reasons.append('an older record still waited for a response')
                    late = [burst for burst in failing['bursts'] + first['bursts'] if burst['clock'] > halt]
                    if len(late) > 1:
                        reasons.append('%d bursts of the VNO addressed after the response' % len(late))
                    words = [burst['data'][0] for burst in (failing['bursts'][0], first['bursts'][0])
                             if burst['data']]
                    if len(words) == 2 and (words[1] - words[0]) & 0xFFFF != 1:
                        reasons.append('SEQ %d after SEQ %d' % (words[1] & 0xFFFF, words[0] & 0xFFFF))
                    for record in later[1:]:
                        reasons.append('record at position %d, line %d' % (record['position'],
                                                                           self.run.line(record['clock'])))
                    if reasons:
                        self.fail('VNO %d record written while halted by the error response at line %d, before '
                                  'RESTART: %s' % (v, self.run.line(halt), ', '.join(reasons)))

    def check_records(self, found):
        self.halted_records(found)
        seen = {}
        good_count = {}
        self.good = []
        self.failed = []
        errors = [(record['vno'], record['epoch'], burst['resp_clock']) for record in found
                  for burst in record['bursts'] if burst['resp']]
        for record in found:
            v, epoch = record['vno'], record['epoch']
            words = [word for burst in record['bursts'] for word in burst['data']]
            if len(words) < 8:
                if epoch == len(self.starts) - 1:
                    self.fail('VNO %d record at position %d has %d words' % (v, record['position'], len(words)))
                continue
            length = 64 + ((words[3] >> 32) & 0xFFFF)
            responses = [burst['resp'] for burst in record['bursts']]

            # an error response halts the ring, and a record in progress stops after the burst being built
            halts = [clock for vno, number, clock in errors
                     if vno == v and number == epoch and clock >= record['clock']]
            if 'halted' in record:
                halts.append(record['halted'])
            late = [burst for burst in record['bursts'] if halts and burst['clock'] > min(halts)]
            abandoned = len(words) * 8 < length and bool(halts) and len(late) <= 1
            if (len(words) * 8 < length and not abandoned) or None in responses:
                if epoch == len(self.starts) - 1:
                    self.fail('VNO %d record at position %d incomplete (%d of %d bytes, responses %s)' % (
                        v, record['position'], 8 * len(words), length, responses))
                continue
            if len(words) != (length + 7) // 8 and not abandoned:
                self.fail('VNO %d record at position %d: %d words for %d bytes' % (
                    v, record['position'], len(words), length))
            good = all(resp == 0 for resp in responses) and not abandoned and 'halted' not in record
            record['good'] = good
            record['end'] = max(burst['resp_clock'] for burst in record['bursts'])
            meta = records.parse(b''.join(word.to_bytes(8, 'little') for word in words))
            key = (v, meta.carrier, meta.slot, meta.sftime)
            entry = self.by_key.get(key)
            if meta.vno != v or entry is None:
                self.fail('VNO %d record for VNO %d carrier %d slot %d superframe time %d matches no model burst' % (
                    v, meta.vno, meta.carrier, meta.slot, meta.sftime))
                continue
            record['entry'] = entry
            name = 'VNO %d carrier %d slot %d superframe %d' % (v, meta.carrier, meta.slot, entry['number'])
            if entry['index'] in seen:
                self.fail('%s: written twice' % name)
                continue
            seen[entry['index']] = record
            outcome = 'record' if good else 'bus_error'
            if outcome not in entry['allowed']:
                self.fail('%s: %s written, the model allows %s' % (name, 'record' if good else 'errored record',
                                                                   entry['allowed']))
            expected = [int(word, 16) for word in entry.get('beats', [])]
            if len(expected) != len(words) and not (abandoned and len(words) < len(expected)):
                self.fail('%s: %d words, model %d' % (name, len(words), len(expected)))
            for w, (seen_word, model_word) in enumerate(zip(words, expected)):
                mask = self.mask[w] if w < 8 else (1 << 64) - 1
                if (seen_word ^ model_word) & mask:
                    self.fail('%s word %d: %016x, model %016x' % (name, w, seen_word, model_word))
                    break
            if expected and ((words[3] >> 8) & 0xFFFFF) < ((expected[3] >> 8) & 0xFFFFF):
                self.fail('%s: %d decoder clocks, fewer than the model %d' % (
                    name, (words[3] >> 8) & 0xFFFFF, (expected[3] >> 8) & 0xFFFFF))

            # sequence, ring position and room
            count = good_count.get((v, epoch), 0)
            entries = 1 << self.vnos[v]['ring_log2']
            if (good and meta.seq != count) or (not good and meta.seq < count):
                self.fail('%s: SEQ %d after %d good records' % (name, meta.seq, count))
            if record['position'] != meta.seq % entries:
                self.fail('%s: SEQ %d at ring position %d' % (name, meta.seq, record['position']))
            consumer = ([0] + [data & 0xFFFF for clock, data in self.writes(top.vno_reg(v, top.RING_CONS))
                               if self.epoch_of(clock) == epoch and clock < record['clock']])[-1]
            if (meta.seq - consumer) & 0xFFFF >= entries:
                self.fail('%s: SEQ %d started with the consumer index at %d, ring of %d' % (
                    name, meta.seq, consumer, entries))
            if good:
                good_count[(v, epoch)] = count + 1
                self.good.append(record)
            else:
                self.failed.append(record)
            record['meta'] = meta

        # order within a VNO follows the demapping order
        for v in self.vnos:
            done = [r for r in self.good if r['vno'] == v and 'finish' in r['entry']]
            for a in done:
                for b in done:
                    if a['epoch'] == b['epoch'] and a['entry']['finish'] + top.ORDER_MARGIN < b['entry']['finish'] \
                            and a['clock'] > b['clock']:
                        self.fail('VNO %d: record of slot %d written before that of slot %d, which finished first' % (
                            v, b['entry']['slot'], a['entry']['slot']))
        self.recorded = seen
        self.good_count = good_count

    # ADMISSIONS AND THE FATE OF EVERY BURST

    def admissions(self):
        """Admission requests matched to model bursts, and the descriptor life of each granted one."""
        self.requests = {}          # burst index: (clock, grant, desc)
        self.desc_life = []         # (desc, vno, burst index, grant clock)
        used = set()
        request = None
        current = {}
        self.dend = {}
        self.decodes = []           # (clock, kind, vno, desc, iterations, clocks)
        for clock, kind, fields in self.run.ports:
            if clock < self.starts[0]:
                continue
            if kind == 'RESET' and fields[0] == '1':
                current = {}
                request = None
            elif kind == 'REQ':
                request = (clock, int(fields[0]), int(fields[1]), int(fields[2]), int(fields[3]))
            elif kind == 'ADM':
                if request is None:
                    self.fail('admission answer without a request at clock %d' % clock)
                    continue
                at, car, vno, slot, sfn = request
                request = None
                desc, grant = int(fields[0]), int(fields[1])
                epoch = self.epoch_of(at)
                line = self.run.line(at)
                candidates = [e for e in self.bursts if e['phase'] == epoch and e['car'] == car and e['vno'] == vno
                              and e['slot'] == slot and e['sfn'] == sfn and e['index'] not in used
                              and abs(e['heard'] - line) < REQUEST_REACH]
                if not candidates:
                    self.fail('admission request of VNO %d carrier %d slot %d at line %d matches no model burst' % (
                        vno, car, slot, line))
                    continue
                entry = min(candidates, key=lambda e: abs(e['heard'] - line))
                used.add(entry['index'])
                self.requests[entry['index']] = (clock, grant, desc)
                if grant:
                    current[desc] = entry
            elif kind == 'DEND':
                desc, code = int(fields[0]), int(fields[1])
                entry = current.get(desc)
                if entry is None:
                    self.fail('demap end of descriptor %d never granted (clock %d)' % (desc, clock))
                    continue
                self.dend[entry['index']] = (clock, code)
                self.decodes.append((clock, 'end' if code == 0 else 'abort', entry['vno'], desc, 0, 0))
            elif kind in ('DEC', 'DONE'):
                desc = int(fields[0])
                entry = current.get(desc)
                if entry is None:
                    self.fail('%s of descriptor %d never granted (clock %d)' % (kind, desc, clock))
                    continue
                if kind == 'DEC':
                    self.decodes.append((clock, 'dispatch', entry['vno'], desc, 0, 0))
                else:
                    self.decodes.append((clock, 'done', entry['vno'], desc, int(fields[1]), int(fields[2])))

    def fates(self):
        """Outcomes each burst can have had, given what the ports and buses show."""
        last = len(self.starts) - 1
        choices = {}
        pre_admission = ('overrun_detected', 'overrun_window', 'no_detect', 'plan_conflict', 'plan_conflict_refused',
                         'header_error', 'header_mismatch', 'carrier_disabled_refused', 'carrier_disabled_window',
                         'carrier_disabled_detected', 'reset')
        for entry in self.bursts:
            index = entry['index']
            name = 'VNO %d carrier %d slot %d superframe %d' % (entry['vno'], entry['car'], entry['slot'],
                                                                entry['number'])
            allowed = set(entry['allowed'])
            cut = entry['phase'] < last
            if cut:
                allowed.add('reset')
            if index in self.recorded:
                record = self.recorded[index]
                choices[index] = ['record' if record['good'] else 'bus_error']
                continue
            request = self.requests.get(index)
            if request is None:
                options = [o for o in pre_admission if o in allowed]
                if not options:
                    self.fail('%s: never asked for admission, the model allows %s' % (name, sorted(allowed)))
                    continue
                choices[index] = options
                continue
            clock, grant, desc = request
            if not grant:
                if 'quota' not in allowed and not self.quota_justified(entry, clock):
                    self.fail('%s: refused admission at line %d, with pages and enable allowing it' % (
                        name, self.run.line(clock)))
                choices[index] = ['quota']
                continue
            end = self.dend.get(index)
            if end is None:
                options = ['reset'] if cut else []
            elif end[1] == 1:
                options = [o for o in ('overrun_admitted', 'reset') if o in allowed]
            else:
                options = [o for o in ('flushed', 'bus_error', 'reset') if o in allowed]
            if not options:
                self.fail('%s: admitted, demapping %s, no record, the model allows %s' % (
                    name, 'never ended' if end is None else 'ended with code %d' % end[1], sorted(allowed)))
                continue
            choices[index] = options
        self.choices = choices

    def quota_justified(self, entry, clock):
        """A refusal is legal while the VNO is disabled or its pages leave no room."""
        vno = entry['vno']
        enabled = 1
        for when, data in self.ctrl_switches(vno):
            if when < clock - ENABLE_MARGIN:
                enabled = data & 1
            elif when < clock + 50 and not data & 1:
                enabled = 0
        if not enabled:
            return True
        need = 4 if entry.get('long') else 1
        polls = [pages for when, pages in self.polls.get(vno, []) if abs(when - clock) < POLL_MARGIN]
        return bool(polls) and max(polls) + need > self.vnos[vno]['quota']

    # STATISTICS

    def final_registers(self):
        """Registers read after END: statistics, VNO registers and IRQ."""
        values = {}
        for clock, write, addr, data, err in self.run.software:
            if clock >= self.run.end and not write:
                values[addr] = data
        return values

    def check_statistics(self):
        regs = self.final_registers()
        last = len(self.starts) - 1
        # the testbench waits for every VNO to drain before it reads the registers
        if not self.run.drained:
            self.fail('the run ended without every VNO drained')
        # registers judged below must have been read at the end, or an unread one would pass as 0
        wanted = [0x018] + [0x400 + 0x40 * v + offset for v in sorted(self.vnos)
                            for offset in (top.RING_PROD, top.VNO_STATUS, top.VNO_IRQ_MASK, top.VNO_PAGES)]
        unread = [addr for addr in wanted if addr not in regs]
        if unread:
            self.fail('registers %s not read at the end' % ' '.join('%03x' % addr for addr in unread))
        for v in sorted(self.vnos):
            counters = [regs.get(top.stat_reg(v, k)) for k in range(records.NSTAT)]
            if None in counters:
                self.fail('VNO %d statistics not read at the end' % v)
                continue
            entries = [e for e in self.bursts if e['vno'] == v and e['phase'] == last and e['index'] in self.choices]
            good = [r for r in self.good if r['vno'] == v and r['epoch'] == last]

            # drops: fixed outcomes first, then a flow for bursts with several possible reasons
            need = {reason: counters[records.EVT_DROP[reason]] for reason in records.DROP_REASONS}
            flexible = []
            for e in entries:
                reasons = sorted({OUTCOMES[o][0] for o in self.choices[e['index']]} - {None}) \
                    if 'record' not in self.choices[e['index']] else [None]
                if 'reset' in self.choices[e['index']]:
                    continue
                if len(reasons) == 1:
                    if reasons[0] is not None:
                        need[reasons[0]] -= 1
                else:
                    flexible.append((e, reasons))
            if any(count < 0 for count in need.values()) or not assign(flexible, need):
                self.fail('VNO %d drop counters %s cannot be matched to the bursts (fixed leave %s, %d open)' % (
                    v, counters[2:11], need, len(flexible)))
            if counters[records.EVT_RECORD] != len(good):
                self.fail('VNO %d: %d records counted, %d written with OKAY' % (
                    v, counters[records.EVT_RECORD], len(good)))
            crc_fail = sum(1 for r in good if not r['meta'].crc_ok)
            if counters[records.EVT_CRC_FAIL] != crc_fail:
                self.fail('VNO %d: %d CRC failures counted, %d written' % (v, counters[records.EVT_CRC_FAIL],
                                                                           crc_fail))

            # windows and detections, within what the outcomes allow
            opened = [[OUTCOMES[o][1] for o in self.choices[e['index']]] for e in entries]
            detected = [[OUTCOMES[o][2] for o in self.choices[e['index']]] for e in entries]
            for k, name, values in ((0, 'windows', opened), (1, 'detections', detected)):
                low = sum(min(x) for x in values)
                high = sum(max(x) for x in values)
                if not low <= counters[k] <= high:
                    self.fail('VNO %d: %d %s counted, the bursts allow %d to %d' % (v, counters[k], name, low, high))
            ooo = sum(e['ooo'] for e in self.bursts if e['vno'] == v and e['phase'] == last)
            if counters[15] != ooo:
                self.fail('VNO %d: %d entries out of order counted, model %d' % (v, counters[15], ooo))

            # decoder clocks and iterations as the decoder reported them
            last_start = self.starts[-1]
            done = [d for d in self.decodes if d[1] == 'done' and d[2] == v and d[0] >= last_start]
            if counters[13] != sum(d[5] for d in done) & 0xFFFFFFFF:
                self.fail('VNO %d: %d decoder clocks counted, %d reported' % (v, counters[13], sum(d[5] for d in done)))
            if counters[14] != sum(d[4] for d in done) & 0xFFFFFFFF:
                self.fail('VNO %d: %d iterations counted, %d reported' % (v, counters[14], sum(d[4] for d in done)))
            recorded_iterations = sum(r['meta'].iterations for r in good)
            if recorded_iterations > counters[14]:
                self.fail('VNO %d: records carry %d iterations, more than the %d counted' % (
                    v, recorded_iterations, counters[14]))

            # ring registers and status at the end
            base = 0x400 + 0x40 * v
            prod = regs.get(base + top.RING_PROD, 0) & 0xFFFF
            if prod != len(good) & 0xFFFF:
                self.fail('VNO %d: producer index %d after %d good records' % (v, prod, len(good)))
            status = regs.get(base + top.VNO_STATUS, 0)
            mask = regs.get(base + top.VNO_IRQ_MASK, 0) & 7
            drops = sum(counters[2:11])
            expected = (int(bool(good)) | int(any(r['vno'] == v and r['epoch'] == last for r in self.failed)) << 1
                        | int(drops > 0) << 2)
            if status & 7 != expected:
                self.fail('VNO %d: status %x, expected RECORD, BUS_ERROR, DROP = %x' % (v, status & 7, expected))
            if status & 0x300 != 0x200:
                self.fail('VNO %d: status %x at the end, expected drained and not halted' % (v, status))
            if regs.get(base + top.VNO_PAGES, 0) != 0:
                self.fail('VNO %d holds %d pages at the end' % (v, regs.get(base + top.VNO_PAGES)))
            if ((regs.get(0x018, 0) >> v) & 1) != int(bool(status & mask & 7)):
                self.fail('VNO %d: IRQ bit %d with status %x under mask %x' % (
                    v, (regs.get(0x018, 0) >> v) & 1, status, mask))
        lines = [int(fields[0], 16) for clock, kind, fields in self.run.ports
                 if kind == 'IRQ' and clock <= self.run.end]
        if lines and 0x018 in regs and lines[-1] != regs[0x018]:
            self.fail('irq port %02x, IRQ register %02x at the end' % (lines[-1], regs[0x018]))

    # INTERRUPTS

    def check_interrupts(self):
        """With no status write, an interrupt rises by the first record and stays high."""
        last_start = self.starts[-1]
        levels = [(clock, int(fields[0], 16)) for clock, kind, fields in self.run.ports
                  if kind == 'IRQ' and last_start < clock <= self.run.end]
        for v in self.vnos:
            if self.writes(top.vno_reg(v, top.VNO_STATUS)):
                continue
            good = [r['end'] for r in self.good if r['vno'] == v and r['epoch'] == len(self.starts) - 1]
            if not good:
                continue
            level = ([0] + [value >> v & 1 for clock, value in levels if clock <= min(good) + 64])[-1]
            if not level:
                self.fail('VNO %d: interrupt low 64 clocks after its first record at line %d' % (
                    v, self.run.line(min(good))))
            rises = [clock for clock, value in levels if value >> v & 1]
            falls = [clock for clock, value in levels if rises and clock > rises[0] and not value >> v & 1]
            if falls:
                self.fail('VNO %d: interrupt fell at line %d with no status write' % (v, self.run.line(falls[0])))

    # TABLE WRITES AND AXI STOP

    def check_code_writes(self):
        """A code write is refused only while a codeword may hold the code, and taken only while none surely does."""
        codes = {int(index): span for index, span in self.setup['codes'].items()}
        written = {r['entry']['index']: r for r in self.good + self.failed if 'entry' in r}
        count = refused = 0
        for clock, write, addr, data, err in self.run.software:
            if not write or addr >> 16 != 5 or clock >= self.run.end:
                continue
            # configuration writes come before the first strobe of their phase
            phase = self.setup['phases'][min(self.epoch_of(clock), len(self.setup['phases']) - 1)]
            if clock < self.run.clock(phase['strobes'][0]):
                continue
            word = (addr & 0xFFFF) >> 2
            if word >= 0x1000:
                code = (word - 0x1000) // 4
            else:
                code = next((index for index, (base, edges) in codes.items() if base <= word < base + edges), None)
            count += 1
            refused += err
            may, sure = [], []
            for entry in self.bursts:
                request = self.requests.get(entry['index'])
                if entry.get('code') != code or request is None or not request[1]:
                    continue
                record = written.get(entry['index'])
                released = record['end'] if record else None
                if request[0] <= clock + 50 and (released is None or released >= clock - 50):
                    may.append(entry)
                if request[0] < clock - 200 and record is not None and record['clock'] > clock + 200:
                    sure.append(entry)
            if err and not may:
                self.fail('code %s word %x write refused at line %d with no codeword holding the code' % (
                    code, word, self.run.line(clock)))
            if not err and sure:
                self.fail('code %s word %x written at line %d while %d codewords hold the code' % (
                    code, word, self.run.line(clock), len(sure)))
        self.notes.append('%d code table writes in traffic, %d refused' % (count, refused))
        # the scenario plans code writes in traffic, and a run without them checks nothing here
        planned = sum(1 for phase in self.setup['phases'] for clock, kind, addr, data in phase['controls']
                      if kind == 'write' and addr >> 16 == 5)
        if planned and not count:
            self.fail('%d code table writes planned in traffic, none in the run' % planned)

    def check_axi_stop(self):
        """No burst starts while AXI_STOP is set, beyond one already offered."""
        writes = self.writes(0x004)
        planned = sum(1 for phase in self.setup['phases'] for clock, kind, addr, data in phase['controls']
                      if kind == 'write' and addr == 0x004 and data & 1)
        if planned and not any(data & 1 for clock, data in writes):
            self.fail('%d AXI stops planned, none written in the run' % planned)
        for number, (clock, data) in enumerate(writes):
            if not data & 1:
                continue
            release = next((when for when, value in writes[number + 1:] if not value & 1), self.run.end)
            started = [c for c, kind, fields in self.run.ports if kind == 'AW' and clock + 64 < c < release]
            if started:
                self.fail('%d bursts started while AXI_STOP was set, from line %d' % (
                    len(started), self.run.line(started[0])))

    # CARRIER DISABLES AND OVERRUNS AFTER ADMISSION

    def check_events(self):
        """Bursts ended by a carrier disable, and admitted bursts ended by an overrun, in the last phase."""
        last = len(self.starts) - 1
        disabled = aborted = overrun = 0
        for entry in self.bursts:
            options = self.choices.get(entry['index'])
            if entry['phase'] != last or not options:
                continue
            end = self.dend.get(entry['index'])
            if entry.get('disabled'):
                if set(options) <= DISABLED_ENDS:
                    disabled += 1
                    aborted += int(end is not None and end[1] == 1)
            elif end is not None and end[1] == 1:
                overrun += 1
        self.notes.append('%d bursts ended by a carrier disable (%d of them with END ABORT), %d overruns after '
                          'admission' % (disabled, aborted, overrun))
        least = self.setup.get('minimum_events', 0)
        aborts = self.setup.get('minimum_aborts', least)
        if disabled < least:
            self.fail('%d bursts ended by a carrier disable, the scenario needs %d' % (disabled, least))
        if disabled - aborted < 1 and least:
            self.fail('no burst dropped by a carrier disable before its PRE run')
        if aborted < 1 and aborts:
            self.fail('no burst ended with END ABORT by a carrier disable in its payload')
        if overrun < aborts:
            self.fail('%d overruns after admission, the scenario needs %d' % (overrun, aborts))

    def check_pulses(self):
        """A sweep of carrier pulses holds EN low in every clock of PULSE_COVER around the engine's result.

        The result of a pulsed superframe is taken as the DETECT of the superframe before, at the same distance
        from its strobe, because both are on one epoch with the same slot."""
        pulses = self.setup['phases'][-1].get('pulses', [])
        if not pulses:
            return
        # the port log counts a clock one ahead of the testbench, whose clock numbers the strobe and the writes use
        detects = [(clock - 1, int(fields[0])) for clock, kind, fields in self.run.ports
                   if kind == 'EVT1' and int(fields[1]) == det.EVT_DETECT]
        low = set()
        for pulse in pulses:
            reference = self.run.clock(pulse['reference']) + 1
            strobe = self.run.clock(pulse['strobe']) + 1
            found = [clock for clock, vno in detects if vno == pulse['vno'] and reference <= clock < strobe]
            if len(found) != 1:
                self.fail('carrier %d: %d DETECT events of VNO %d in the superframe before the pulse at line %d' % (
                    pulse['car'], len(found), pulse['vno'], pulse['strobe'] + pulse['j']))
                continue
            result = found[0] - reference
            low.update(range(pulse['j'] + 1 - result, pulse['j'] + pulse['clocks'] + 1 - result))
        if not low:
            return
        self.notes.append('%d carrier pulses hold EN low from %+d to %+d clocks of the result' % (
            len(pulses), min(low), max(low)))
        missed = [k for k in range(PULSE_COVER[0], PULSE_COVER[1] + 1) if k not in low]
        if missed:
            self.fail('no carrier pulse holds EN low in clocks %s of the result' % ' '.join('%+d' % k for k in missed))

    # QUOTAS

    def read_polls(self):
        self.polls = {}
        for clock, write, addr, data, err in self.run.software:
            if not write and 0x400 <= addr < 0x600 and (addr - 0x400) % 0x40 == top.VNO_PAGES and clock < self.run.end:
                v = (addr - 0x400) // 0x40
                self.polls.setdefault(v, []).append((clock, data & 0x7F))

    def check_quotas(self):
        count = 0
        for v, polls in self.polls.items():
            quota = self.vnos[v]['quota'] if v in self.vnos else 0
            for clock, pages in polls:
                count += 1
                if pages > quota:
                    self.fail('VNO %d holds %d pages, quota %d (line %d)' % (v, pages, quota, self.run.line(clock)))
        self.notes.append('%d page polls' % count)
        if count == 0:
            self.fail('no page poll was made')

    # DECODER WAIT

    def check_wait(self):
        """A VNO that stays eligible waits at most the sum over the other VNOs of quantum plus cost."""
        last_start = self.starts[-1]
        cost = {v: self.vnos[v]['cost'] for v in self.vnos}
        for clock, kind, vno, desc, iterations, clocks in self.decodes:
            if kind == 'done':
                cost[vno] = max(cost[vno], clocks)
        bound = {v: sum(self.vnos[u]['quantum'] + cost[u] for u in self.vnos if u != v) for v in self.vnos}

        # clocks at which a VNO may not be eligible, or the scheduler may wait for out
        blocked = {v: [] for v in self.vnos}
        quiet = []
        for clock, data in self.writes(0x004):
            if data & 1:
                stops = [when for when, d in self.writes(0x004) if when > clock and not d & 1]
                quiet.append((clock, (stops[0] if stops else self.run.end) + QUIET_AFTER_HOLD))
        # held responses block only their own VNO, because its ring entries are reserved ahead
        for phase in self.setup['phases']:
            for clock, kind, vno, value in phase['controls']:
                if kind == 'stall' and vno in blocked:
                    start = self.run.clock(clock)
                    blocked[vno].append((start - 100, start + value + QUIET_AFTER_HOLD))
        disabled = {v: [] for v in self.vnos}
        for v in self.vnos:
            switches = self.ctrl_switches(v)
            enabled, since = 1, 0
            for clock, data in switches:
                if enabled and not data & 1:
                    since = clock
                if not enabled and data & 1:
                    blocked[v].append((since - ENABLE_MARGIN, clock + ENABLE_MARGIN))
                    disabled[v].append((since, clock))
                if data & 2:
                    blocked[v].append((clock - ENABLE_MARGIN, clock + ENABLE_MARGIN))
                enabled = data & 1
            if not enabled:
                blocked[v].append((since - ENABLE_MARGIN, self.run.end))
                disabled[v].append((since, self.run.end))
            for record in self.failed:
                if record['vno'] == v:
                    restarts = [clock for clock, data in switches if data & 2 and clock > record['end']]
                    blocked[v].append((record['clock'] - 100, (restarts[0] if restarts else self.run.end)
                                       + ENABLE_MARGIN))

        def inside(spans, clock):
            return any(low <= clock <= high for low, high in spans)

        cons = {v: sorted((clock, data & 0xFFFF) for clock, data in self.writes(top.vno_reg(v, top.RING_CONS))
                          if clock >= last_start) for v in self.vnos}

        # eligibility is looked at on every decoder event and wherever a span or the consumer index changes
        edges = [clock for spans in list(blocked.values()) + [quiet] for span in spans for clock in span]
        edges += [clock for writes in cons.values() for clock, _ in writes]
        events = sorted([(c, 0, k, v, d, i, n) for c, k, v, d, i, n in self.decodes if c >= last_start]
                        + [(c, 1, 'tick', 0, 0, 0, 0) for c in edges if last_start <= c <= self.run.end])
        queue = {v: 0 for v in self.vnos}
        dispatched = {v: 0 for v in self.vnos}
        waiting = {v: None for v in self.vnos}
        others = {v: 0 for v in self.vnos}
        in_decode = None
        measured = worst = longest = 0

        def eligible(v, clock):
            consumer = ([0] + [data for when, data in cons[v] if when <= clock])[-1]
            room = (dispatched[v] - consumer) & 0xFFFF < (1 << self.vnos[v]['ring_log2']) - 1
            return queue[v] > 0 and room and not inside(blocked[v], clock) and not inside(quiet, clock)

        for clock, _, kind, vno, desc, iterations, clocks in events:
            # a disabled VNO flushes its queue and queues nothing
            for v in self.vnos:
                if inside(disabled[v], clock):
                    queue[v] = 0
            if kind == 'end':
                queue[vno] += 0 if inside(disabled[vno], clock) else 1
            elif kind == 'dispatch':
                queue[vno] = max(queue[vno] - 1, 0)
                dispatched[vno] += 1
                in_decode = vno
                if waiting[vno] is not None:
                    wait = clock - waiting[vno]
                    measured += 1
                    limit = bound[vno] + SCHEDULING_GAP * (others[vno] + 1)
                    worst = max(worst, wait * 1.0 / limit)
                    longest = max(longest, wait)
                    if wait > limit:
                        self.fail('VNO %d waited %d clocks for the decoder from line %d, bound %d' % (
                            vno, wait, self.run.line(waiting[vno]), limit))
                waiting[vno] = None
                for v in self.vnos:
                    if v != vno:
                        others[v] += 1
            elif kind == 'done':
                in_decode = None
            for v in self.vnos:
                if v == in_decode or not eligible(v, clock):
                    waiting[v] = None
                elif waiting[v] is None:
                    waiting[v] = clock
                    others[v] = 0
        self.notes.append('%d decoder waits measured, longest %d clocks, worst %.3f of the bound' % (
            measured, longest, worst))
        if not measured:
            self.fail('no decoder wait measured, so the wait bound is not checked')


def assign(flexible, need):
    """Each burst takes one of its reasons and every reason gets exactly need[reason] bursts."""
    if sum(need.values()) != len(flexible):
        return False
    holder = {reason: [] for reason in need}

    def place(index, visited):
        for reason in flexible[index][1]:
            if reason is None or reason in visited:
                continue
            visited.add(reason)
            if len(holder[reason]) < need[reason]:
                holder[reason].append(index)
                return True
            for other in list(holder[reason]):
                holder[reason].remove(other)
                if place(other, visited):
                    holder[reason].append(index)
                    return True
                holder[reason].append(other)
        return False

    return all(place(index, set()) for index in range(len(flexible)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    with open(os.path.join(args.out, 'check.json')) as handle:
        setup = json.load(handle)
    checker = Checker(setup, Run(args.out))
    checker.starts = checker.epochs()
    if len(checker.starts) != len(setup['phases']):
        checker.fail('%d resets seen, the scenario has %d phases' % (len(checker.starts), len(setup['phases'])))
    checker.read_polls()
    checker.check_records(checker.axi_records())
    checker.admissions()
    checker.fates()
    checker.check_statistics()
    checker.check_quotas()
    checker.check_wait()
    checker.check_code_writes()
    checker.check_interrupts()
    checker.check_axi_stop()
    outcomes = {}
    for index, options in checker.choices.items():
        outcomes[options[0] if len(options) == 1 else 'open'] = outcomes.get(
            options[0] if len(options) == 1 else 'open', 0) + 1
    checker.check_events()
    checker.check_pulses()
    per_vno = [sum(1 for r in checker.good if r['vno'] == v) for v in range(8)]
    checker.notes.append('records per VNO %s' % ' '.join(str(count) for count in per_vno))
    codes_seen = sorted({(r['meta'].mod, r['meta'].code) for r in checker.good})
    checker.notes.append('modulation and code of the records %s' % ' '.join('%d/%d' % item for item in codes_seen))
    print('check %s: %d bursts, %d records, %d errored records, outcomes %s, %s' % (
        setup['name'], len(setup['bursts']), len(checker.good), len(checker.failed),
        ' '.join('%s=%d' % item for item in sorted(outcomes.items())), ', '.join(checker.notes)))
    if checker.errors:
        print('FAIL check %s: %d errors' % (setup['name'], len(checker.errors)))
        sys.exit(1)
    print('PASS check %s' % setup['name'])


if __name__ == '__main__':
    main()
