import argparse
import heapq
import os
from dataclasses import dataclass, field

import numpy as np

from . import btp, channel, codes, ddc, det, dmp, fx, gen, hdr, ldpc, lre, mf, records, trk

FIRST_TIMESTAMP = 0         # tmr_timestamp of the first line of adc.txt, unless the scenario loads another
TIME_MODULO = 1 << 48
ORDER_MARGIN = 3000         # clocks between demap ends of one VNO's bursts on different carriers
SETTLE = 2000               # valid samples before the first strobe
TAIL = 12000                # clocks after the last burst for decoding and records
LEAD_MARGIN = 1500
TIMING_MARGIN = 400         # clocks by which a timing-dependent outcome must be clear
ADMIT_SLACK = 1000          # clocks of header decision, admission and queueing beyond the estimate chain
RUN_ORDER_MARGIN = 100      # clocks by which a preamble run starts ahead of a later header end
CONTROL_MARGIN = 2000       # clocks between a late APB access and any event whose order with it decides an outcome
HEADER_LATENCY = 2000       # clocks from the end of a header at the ADC to its admission, at most
DECODE_LATENCY = 6000       # clocks from a codeword's demap end to its record handed to out, ring permitting
RELEASE_LATENCY = 3000      # clocks from a record handed to out to its release, responses not held

# APB REGIONS AND REGISTERS
REG_DET_ETA = 0x00C
REG_HDR_DMAX = 0x010


def car_reg(c, offset):
    return 0x100 + 0x20 * c + offset


def vno_reg(v, offset):
    return 0x400 + 0x40 * v + offset


def stat_reg(v, k):
    return 0x800 + 0x40 * v + 4 * k


def region(number, word):
    return (number << 16) | (4 * word)


CAR_CTRL, CAR_NCO, CAR_MFSTEP, CAR_CPS, CAR_DUEOFS, CAR_REGION = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
CAR_FDELAY = 0x1C
VNO_CTRL, VNO_STATUS, VNO_IRQ_MASK, VNO_QUOTA, VNO_QUANTUM, VNO_ICAP = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
RING_BASE, RING_CFG, RING_PROD, RING_CONS, VNO_PAGES = 0x18, 0x1C, 0x20, 0x24, 0x28

# DIR_BASE, DIR_SHAPE and DIR_EDGES bits kept by the code directory
DIR_FIELD_MASKS = (0xFFF, 0x7F7F7F, 0x1FFF)

# record metadata compared: all but the decoder clocks of word 3, which depend on LLR buffer waits
META_MASK = [(1 << 64) - 1] * 8
META_MASK[3] &= ~(((1 << 20) - 1) << 8)


# BUS DUMPS
# Field widths of every inter-unit bus, in the order the bus monitor writes them after the clock.
BUS_FIELDS = {
    'mf': (3, 16, 16, 32, 1, 2),
    'win': (3, 3, 11, 24, 16, 8, 2),
    'det_bst': (3, 3, 11, 16, 8, 7, 32, 2, 48),
    'det_sym': (3, 2, 1, 16, 16, 2),
    'lre_est': (3, 24),
    'lre_sym': (3, 2, 1, 16, 16, 2),
    'hdr_res': (3, 1, 32, 17),
    'hdr_adm': (3, 3, 11, 3, 17, 33, 32, 2, 48, 24),
    'sch_adm': (3, 1, 7),
    'trk_seg': (3, 1, 1, 16, 16, 17, 16),
    'trk_bend': (3, 2, 16),
    'dmp_wr': (7, 7, 384),
    'dmp_end': (7, 2, 16),
    'dec': (7, 33, 6),
    'done': (7, 6, 20, 1, 1),
    'ldpc_wr': (7, 7, 384),
    'rec': (7, 3, 3, 2, 11, 3, 2, 4, 1, 48, 16, 32, 24, 6, 1, 1, 16, 20, 7),
    'evt': (2, 3, 4),
}


def bus_line(name, fields):
    widths = BUS_FIELDS[name]
    return ' '.join('%x' % (int(value) & ((1 << width) - 1)) for value, width in zip(fields, widths))


# SCENARIO DESCRIPTION

@dataclass
class Vno:
    index: int
    quota: int = 16
    quantum: int = 8192
    icap: int = 20
    ring_base: int = 0
    ring_log2: int = 4
    ring_stride: int = 3
    plan_base: int = 0
    plan_cap: int = 8
    irq_mask: int = 7


@dataclass
class Transmit:
    """What goes on air in one slot."""
    present: bool = True
    modcod_index: int = 3
    vno_tag: int = None               # defaults to the slot's VNO
    header_flips: int = 0             # header bits inverted on air
    truncate: bool = False            # send the preamble, header and one segment only
    impairment: channel.Impairment = None
    modcod_word: int = None           # MODCOD entry the transmitter uses, defaults to the configured one


@dataclass
class Phase:
    """One traffic period: configuration, superframes with their plans, bursts."""
    lead: int = 0                     # clocks with adc_valid low before the first sample
    superframe_symbols: int = 2000
    plans: list = field(default_factory=list)      # per superframe: list of gen.Slot
    sends: list = field(default_factory=list)      # per superframe: list of Transmit, one per slot
    swap_each: bool = False
    swap_vnos: list = None            # VNOs whose plan is reloaded at each swap, None for all


@dataclass
class Scenario:
    name: str
    carriers: list
    vnos: list
    modcods: dict
    code_indices: list
    phases: list
    eta: int = 0x4000
    dmax: int = 3
    noise_sigma: float = 1000.0
    noise_band: float = 4.0           # noise bandwidth around each carrier, in symbol rates
    reset_after: float = None         # symbols after the first strobe of a phase at which RST comes
    reset_clocks: int = 20
    reset_accesses: list = field(default_factory=list)  # per reset: (kind, clock, address, data) of the access after it
    stimulus: str = None              # seed name of the samples, defaults to the scenario name
    axi_ready: int = 70               # percent of clocks with AWREADY or WREADY high
    stalls: list = field(default_factory=list)    # (phase, symbols after its first strobe, VNO, clocks)
    late_writes: list = field(default_factory=list)    # (phase, symbols after its first strobe, address, data)
    late_reads: list = field(default_factory=list)     # (phase, symbols after its first strobe, address, mask)
    bus_errors: list = field(default_factory=list)     # (phase, symbols after its first strobe, VNO, responses)
    lost_records: dict = field(default_factory=dict)   # VNO: its first records in demap order lost to them
    region_words: dict = field(default_factory=dict)   # carrier: region size in words set instead of the rule
    unchecked: list = field(default_factory=list)      # VNOs whose admissions hang on decoder timing, not compared
    target: tuple = None              # kind and figures of a target measurement, written to target.txt
    checking: bool = False            # timing-dependent outcomes checked after simulation, not predicted
    check: object = None              # called with the scenario, outcomes and back end after the model run
    adc_gaps: tuple = None            # percent, longest gap and seed name of clocks the ADC model holds between lines
    first_timestamp: int = 0          # added to the time base, which the testbench loads before the first line
    late_ops: list = field(default_factory=list)       # (phase, symbols after its first strobe, script lines)
    quota_vnos: list = field(default_factory=list)     # VNOs whose admissions the model decides by quota
    engine_schedule: bool = False     # predict acquisition overruns from det's engine schedule (engine_overruns)
    engine_log: list = field(default_factory=list)     # (carrier, window, ready, start, end, oldest word lost, overrun,
    #                                                      next word lost)
    strobe_writes: list = field(default_factory=list)  # (phase, superframe, plan writes, j, before, script lines)
    strobe_enables: list = field(default_factory=list)  # (phase, superframe, carrier, j) of CAR_CTRL enables at P + j
    loaded_codes: list = field(default_factory=list)   # codes beside the default ones, written like them
    power_on_read: tuple = None       # (clock, address, value) of a read aimed after the power-on reset
    carrier_pulses: list = field(default_factory=list)  # (phase, superframe, carrier, j, clocks) of disables at P + j,
    #                                                      each enabled again `clocks` later
    minimum_aborts: int = None        # END ABORT ends by a disable and overruns after admission that a checked run
    #                                   must show, random_traffic.MIN_EVENTS unless given


def uw_words(table):
    words = []
    for entry in range(4):
        for w in range(6):
            word = 0
            for k in range(16):
                word |= int(table[entry][16 * w + k]) << (2 * k)
            words.append((8 * entry + w, word))
    return words


def car_ctrl(car, en):
    return fx.pack([(0, 1, en), (1, 3, car.decim()), (4, 2, car.rolloff), (6, 2, car.uwsel),
                    (8, 7, car.l0), (16, 5, search_halfwidth(car)), (24, 8, car.loop)])


def filter_delay_samples(car):
    """CAR_FDELAY: the ddc and mf group delay at a Farrow fraction of 1/2, in 2-sps samples, rounded."""
    cps = car.clocks_per_symbol
    return int(round(2 * mf.filter_delay(car.decim(), cps, mu=0.5) / cps))


def search_halfwidth(car, uncertainty=0.5):
    """W: the smallest that covers the spread of the filter delay and a burst timing error of uncertainty symbols."""
    if car.halfwidth is not None:
        return car.halfwidth
    spread = 0.5 + 3 * (1 << car.decim()) / car.clocks_per_symbol
    return int(np.ceil(spread / 2 + uncertainty))


def pipeline_delay(car):
    """Clocks from a burst at the ADC to its matched filter samples, less the search half-width."""
    cps = car.clocks_per_symbol
    decim = car.decim()
    entries = mf.entries_needed(car.rate)
    latency = 6 + 6 * decim + mf.PIPE_LATENCY + mf.max_gap(entries)
    return int(round(mf.filter_delay(decim, cps, mu=0.5) + latency - search_halfwidth(car) * cps))


def region_sizes(carriers):
    """Sample buffer regions: the longest window span plus a share by symbol rate."""
    floor_words = {c.index: (2 * c.l0 + 4 * search_halfwidth(c) + 1) // 4 + 2 for c in carriers}
    spare = 2048 - sum(floor_words.values())
    total = sum(c.rate for c in carriers)
    sizes = {}
    base = 0
    for c in carriers:
        size = floor_words[c.index] + int(spare * c.rate / total)
        sizes[c.index] = (base, size)
        base += size
    return sizes


def carrier_regions(sc):
    sizes = region_sizes(sc.carriers)
    for c, words in sc.region_words.items():
        sizes[c] = (sizes[c][0], words)
    return sizes


# CONFIGURATION SCRIPT

class Script:
    def __init__(self):
        self.lines = []
        self.table_accesses = 0
        self.accesses = 0

    def write(self, addr, data, expect_err=False):
        self.lines.append('%s %05x %08x' % ('WE' if expect_err else 'W', addr, data & 0xFFFFFFFF))
        self.accesses += 1
        self.table_accesses += int(addr >> 16 != 0)

    def read(self, addr, data, mask=0xFFFFFFFF):
        self.lines.append('R %05x %08x %08x' % (addr, data & 0xFFFFFFFF, mask))
        self.accesses += 1
        self.table_accesses += int(addr >> 16 != 0)

    def wait(self, clock):
        self.lines.append('T %x' % clock)

    def reset(self, clocks):
        self.lines.append('RST %x' % clocks)

    def reset_access(self, clocks, at, kind, addr, data):
        """Reset, then one access whose access phase is clock `at` after it, clock 1 being the first with rst_n high."""
        if kind == 'write':
            self.lines.append('RSTW %x %x %05x %08x' % (clocks, at, addr, data & 0xFFFFFFFF))
        else:
            self.lines.append('RSTR %x %x %05x %08x %08x' % (clocks, at, addr, data & 0xFFFFFFFF, 0xFFFFFFFF))
        self.accesses += 1

    def axi_ready(self, percent):
        self.lines.append('READY %x' % percent)

    def stall(self, vno, clocks):
        self.lines.append('STALL %x %x' % (vno, clocks))

    def bus_error(self, vno, responses):
        self.lines.append('BERR %x %x' % (vno, responses))

    def clocks_needed(self):
        """Worst case clocks of the accesses so far: 4 per register, 70 per table access."""
        return 4 * (self.accesses - self.table_accesses) + 70 * self.table_accesses


def vno_of_control(addr):
    """VNO whose VNO_CTRL is at addr, None for any other register."""
    if 0x400 <= addr < 0x600 and (addr - 0x400) % 0x40 == VNO_CTRL:
        return (addr - 0x400) // 0x40
    return None


def vno_enable_write(plan_model, addr, data):
    vno = vno_of_control(addr)
    if vno is not None:
        plan_model.set_vno_enable(plan_model.vno_en & ~(1 << vno) | (data & 1) << vno)


def configure(sc, phase, script, plan_model, uw_table, code_table, preset=()):
    start = script.accesses, script.table_accesses

    # A global or VNO register that the access after a reset has written is not written again, so the
    # traffic depends on that access.
    def register(addr, data):
        if addr not in preset:
            script.write(addr, data)

    # global
    register(REG_DET_ETA, sc.eta)
    register(REG_HDR_DMAX, sc.dmax)

    # tables: calendar, UW, MODCOD, codes
    calendar = mf.build_calendar({c.index: mf.entries_needed(c.rate) for c in sc.carriers})
    for entry, word in enumerate(calendar):
        script.write(region(1, entry), word)
    for address, word in uw_words(uw_table):
        script.write(region(3, address), word)
    for entry in range(8):
        script.write(region(4, entry), sc.modcods.get(entry, 0))
    script.write(region(4, 8), 0, expect_err=True)
    for index in sc.code_indices:
        code = code_table[index]
        for offset, word in enumerate(code.matrix_words()):
            script.write(region(5, code.base + offset), word)
        entry = 0x1000 + 4 * index
        script.write(region(5, entry), code.base)
        script.write(region(5, entry + 2), code.edges)
        script.write(region(5, entry + 1), len(code.layers) | (code.cols << 8) | (code.kcols << 16))

    # carriers, disabled while their fields are set
    regions = carrier_regions(sc)
    for car in sc.carriers:
        c = car.index
        script.write(car_reg(c, CAR_CTRL), car_ctrl(car, 0))
        script.write(car_reg(c, CAR_NCO), car.nco())
        script.write(car_reg(c, CAR_MFSTEP), car.mfstep())
        script.write(car_reg(c, CAR_CPS), car.cps())
        script.write(car_reg(c, CAR_DUEOFS), pipeline_delay(car) & 0xFFFFFF)
        base, size = regions[c]
        script.write(car_reg(c, CAR_REGION), base | (size << 16))
        script.write(car_reg(c, CAR_FDELAY), filter_delay_samples(car))
        plan_model.set_carrier(c, 1, car.cps(), pipeline_delay(car))

    # VNOs, plan regions and the first plan in bank 1
    for v in sc.vnos:
        i = v.index
        register(vno_reg(i, VNO_IRQ_MASK), v.irq_mask)
        register(vno_reg(i, VNO_QUOTA), v.quota)
        register(vno_reg(i, VNO_QUANTUM), v.quantum)
        register(vno_reg(i, VNO_ICAP), v.icap)
        register(vno_reg(i, RING_BASE), v.ring_base)
        register(vno_reg(i, RING_CFG), v.ring_log2 | (v.ring_stride << 8))
        register(vno_reg(i, RING_CONS), 0)
        for addr, data in ((btp.vno_reg(i, btp.OFS_BASE), v.plan_base), (btp.vno_reg(i, btp.OFS_CAP), v.plan_cap)):
            err, _ = plan_model.access(True, addr, data)
            script.write(region(2, addr), data, expect_err=bool(err))
    load_plan(sc, phase, 0, script, plan_model)

    for v in sc.vnos:
        script.write(vno_reg(v.index, VNO_CTRL), 1)
    plan_model.set_vno_enable(sum(1 << v.index for v in sc.vnos))
    for car in sc.carriers:
        script.write(car_reg(car.index, CAR_CTRL), car_ctrl(car, 1))
    script.read(car_reg(sc.carriers[0].index, CAR_CTRL), car_ctrl(sc.carriers[0], 1))

    accesses = script.accesses - start[0]
    tables = script.table_accesses - start[1]
    return 4 * (accesses - tables) + 70 * tables


def load_plan(sc, phase, number, script, plan_model, vnos=None):
    """Write superframe `number`'s plan into each VNO's shadow bank and request the swap."""
    for v in sc.vnos:
        if vnos is not None and v.index not in vnos:
            continue
        slots = [s for s in phase.plans[number] if s.vno == v.index]
        shadow = plan_model.active[v.index] ^ 1
        first = plan_model.base[v.index] + shadow * plan_model.cap[v.index]
        for index, slot in enumerate(slots):
            word = btp.entry_word(slot.carrier, slot.start, slot.length, slot.mcmask)
            entry = (first + index) % btp.PLAN_DEPTH
            for addr, data in ((btp.plan_lo(entry), word & 0xFFFFFFFF), (btp.plan_hi(entry), word >> 32)):
                err, _ = plan_model.access(True, addr, data)
                script.write(region(2, addr), data, expect_err=bool(err))
        addr = btp.vno_reg(v.index, btp.OFS_COUNT0 + shadow)
        err, _ = plan_model.access(True, addr, len(slots))
        script.write(region(2, addr), len(slots), expect_err=bool(err))
        plan_model.access(True, btp.vno_reg(v.index, btp.OFS_CTRL), 1)
        script.write(region(2, btp.vno_reg(v.index, btp.OFS_CTRL)), 1)


# AIR INTERFACE

def synthesize(sc, phase, timeline, rng, code_table, uw_table, first_clock, strobes, total):
    """Add every burst of the phase to the ADC samples; returns the placed bursts."""
    placed = []
    carriers = {c.index: c for c in sc.carriers}
    for number, (slots, sends) in enumerate(zip(phase.plans, phase.sends)):
        for slot_index, (slot, send) in enumerate(zip(slots, sends)):
            if not send.present:
                placed.append(gen.Placed(None, slot, slot_index, strobes[number], 0.0, None, 'empty'))
                continue
            car = carriers[slot.carrier]
            mc = sc.modcods.get(send.modcod_index, 0) if send.modcod_word is None else send.modcod_word
            code = code_table[(mc >> 2) & 0xF]
            modcod = gen.ModCod(mod=mc & 3 if mc & 3 != 3 else 0, code=code.index, gamma=(mc >> 6) & 0xFF)
            tag = slot.vno if send.vno_tag is None else send.vno_tag
            header = gen.header_word(tag, send.modcod_index)
            burst = gen.build_burst(rng, code, modcod, send.modcod_index, tag, car.index, car.l0,
                                    uw_table[car.uwsel], header=header)
            if send.header_flips:
                flip = rng.choice(32, send.header_flips, replace=False)
                burst.header_bits = burst.header_bits.copy()
                burst.header_bits[flip] ^= 1
                start = car.l0
                burst.symbols[start:start + 32] = gen.constellation.pi2_bpsk(burst.header_bits)
            if send.truncate:
                keep = car.l0 + 32 + gen.SEG_SYMS
                burst.symbols = burst.symbols[:keep]
                burst.kinds = burst.kinds[:keep]
            impairment = send.impairment or channel.Impairment()
            first = gen.place_time(strobes[number], slot, car)
            begin, wave = channel.burst_waveform(burst, car, first, impairment, rng)
            lo, hi = max(begin, first_clock), min(begin + len(wave), total)
            timeline[lo:hi] += wave[lo - begin:hi - begin]
            placed.append(gen.Placed(burst, slot, slot_index, strobes[number], first, impairment))
    return placed


# RECEIVER CHAIN

def carrier_epoch(car, adc_i, adc_q, first, last, strobe_clocks, stages):
    """ddc and mf of one carrier epoch whose first accepted sample is the ADC line of clock `first`.

    Returns the sample store, the marker counts by running superframe index (only strobes taken in the epoch
    mark it) and the map from a sample count to its ADC clock."""
    i = adc_i[first:last]
    q = adc_q[first:last]
    numbers = [number for number, clock in enumerate(strobe_clocks) if clock >= first]
    marks = [(strobe_clocks[number] - first, (number + 1) & 3) for number in numbers]
    d_i, d_q, sf, sfn, _ = ddc.run_steady(i, q, marks, car.nco(), car.decim())
    result = mf.epoch(d_i, d_q, sf, sfn, car.mfstep(), car.rolloff)
    store = det.Samples(len(result['i']) + 16)
    for k in range(len(result['i'])):
        store.put(int(result['count'][k]), int(result['i'][k]), int(result['q'][k]), 0)
    markers = {}
    for number, k in zip(numbers, np.flatnonzero(result['sf'])):
        markers[number] = int(result['count'][k])
    newest = result['newest']
    period = 1 << car.decim()

    def clock_of(count, newest=newest, period=period):
        index = min(max(count - 1, 0), len(newest) - 1)
        return first + (int(newest[index]) + 1) * period - 1
    stages['mf'].extend((car.index, i, q, n, f, m) for i, q, n, f, m in zip(
        result['i'], result['q'], result['count'], result['sf'], result['sfn']))
    return store, markers, clock_of


def front_end(sc, adc_i, adc_q, first_valid, last_valid, strobe_clocks, stages):
    """ddc and mf of one phase, per carrier: sample store and marker counts."""
    return {car.index: carrier_epoch(car, adc_i, adc_q, first_valid, last_valid, strobe_clocks, stages)
            for car in sc.carriers}


class BackEnd:
    """lre, hdr, trk, dmp, the admission, the decoder and the records, burst by burst."""

    def __init__(self, sc, code_table):
        self.sc = sc
        self.codes = code_table
        self.hdr = hdr.Unit()
        self.hdr.dmax = sc.dmax
        for entry, word in sc.modcods.items():
            self.hdr.config_write(entry, word)
        for index in sc.code_indices:
            self.hdr.directory[index] = code_table[index].directory_entry()
        self.configured_rows = {code.base + offset for code in (code_table[i] for i in sc.code_indices)
                                for offset in range(code.edges)}
        self.trk = trk.Stream()
        self.dmp = dmp.Stream()
        self.stats = {}
        self.records = {}
        self.finished = []            # (demap end clock, carrier, record, header end clock)
        self.controls = []            # (clock, kind, address or VNO, data or mask or clocks, script line)
        self.rings = {v.index: [(0, v.ring_base, v.ring_log2, v.ring_stride)] for v in sc.vnos}
        self.holds = None
        self.desc = 0
        self.quota_order = {}
        self.quota_held = {}
        self.quota_log = []           # (header end clock, VNO, pages needed, quota, granted)
        self.segments_seen = 0
        self.stages = {name: [] for name in BUS_FIELDS}

    def lre_out(self, car, kind, last, i, q, tag):
        self.stages['lre_sym'].append((car, kind, last, i, q, tag))
        self.trk.symbol(car, kind, last, i, q, tag)

    def count(self, vno, k, amount=1):
        self.stats[(vno, k)] = self.stats.get((vno, k), 0) + amount

    def burst(self, burst, window, car, clock_of, abort=False):
        """Run one detected burst whose PRE and HDR symbols are collected; clock_of maps a sample count to its ADC clock."""
        pre_i = [s[0] for s in burst.pre]
        pre_q = [s[1] for s in burst.pre]
        tags = [s[2] for s in burst.pre]
        freq, theta = lre.estimate(pre_i, pre_q, tags)
        self.stages['det_bst'].append(burst.context())
        self.stages['lre_est'].append((car.index, freq))
        k = 0
        rotated = []
        for kind, symbols in ((det.KIND_PRE, burst.pre), (det.KIND_HDR, burst.hdr)):
            for index, (i, q, tag) in enumerate(symbols):
                out_i, out_q = lre.derotate(i, q, theta, freq, k)
                k += 1
                rotated.append((kind, int(index == len(symbols) - 1), out_i, out_q, tag))

        heard = clock_of((burst.track.pos >> 16) + 2)
        self.modcod_table_at(heard)
        directory, rows = self.code_table_at(heard)
        slot = hdr.Slot(window.vno, window.slot, window.len, window.mcmask, burst.l0,
                                    burst.acq.timing, window.sfn, burst.sftime)
        self.hdr.burst(car.index, slot)
        self.hdr.estimate(car.index, freq)
        decision = None
        for kind, last, i, q, tag in rotated:
            self.lre_out(car.index, kind, last, i, q, tag)
            if kind == det.KIND_HDR:
                result = self.hdr.symbol(car.index, kind, last, i, q)
                decision = result or decision
        self.trk.header_result(car.index, decision.passed, decision.bits, decision.mc)
        self.stages['hdr_res'].append((car.index, int(decision.passed), decision.bits, decision.mc))
        if not decision.passed:
            self.count(window.vno, decision.event)
            self.stages['det_sym'].extend((car.index,) + line for line in det.stream(burst, det.END_REJECT))
            self.lre_out(car.index, det.KIND_END, 1, 0, 0, det.END_REJECT)
            self.flush_back()
            return None

        # admission is granted: every scenario keeps a VNO's slots per superframe within its quota, except for
        # the VNOs whose admissions the model decides (sc.quota_vnos)
        mc = decision.mc
        self.check_code_loaded((mc >> 2) & 0xF, directory, rows, heard)
        long_code = (mc >> 14) & 1
        if window.vno in self.sc.quota_vnos and not self.admit_by_quota(window.vno, 4 if long_code else 1, heard):
            a = decision.admission
            self.stages['hdr_adm'].append((a['car'], a['vno'], a['slot'], a['modcod'], a['mc'], a['dir'],
                                           a['timing'], a['sfn'], a['sftime'], a['freq']))
            self.stages['sch_adm'].append((car.index, 0, self.desc))
            self.dmp.admit(car.index, False, self.desc)
            self.stages['det_sym'].extend((car.index,) + line for line in det.stream(burst, det.END_DENY))
            self.lre_out(car.index, det.KIND_END, 1, 0, 0, det.END_DENY)
            self.flush_back()
            self.count(window.vno, records.EVT_DROP['quota'])
            return None
        desc = self.desc
        self.desc += 1
        a = decision.admission
        self.stages['hdr_adm'].append((a['car'], a['vno'], a['slot'], a['modcod'], a['mc'], a['dir'], a['timing'],
                                       a['sfn'], a['sftime'], a['freq']))
        self.stages['sch_adm'].append((car.index, 1, desc))
        self.dmp.admit(car.index, True, desc)
        if abort:
            # first payload word overwritten during the waits: END ABORT before any PAY symbol
            self.stages['det_sym'].extend((car.index,) + line for line in det.stream(burst, det.END_ABORT))
            self.lre_out(car.index, det.KIND_END, 1, 0, 0, det.END_ABORT)
            end = self.trk.ends[-1]
            self.dmp.burst_end(car.index, end[1], end[2])
            self.flush_back()
            self.count(window.vno, records.EVT_DROP['overrun'])
            return None
        det.payload(burst, mc)
        self.stages['det_sym'].extend((car.index,) + line for line in det.stream(burst, det.END_DONE))
        for index, (i, q, tag) in enumerate(burst.pay):
            out_i, out_q = lre.derotate(i, q, theta, freq, k)
            k += 1
            self.lre_out(car.index, det.KIND_PAY, int(index == len(burst.pay) - 1), out_i, out_q, 0)
        self.lre_out(car.index, det.KIND_END, 1, 0, 0, det.END_DONE)
        start = len(self.dmp.writes)
        for segment in self.trk.segments[self.segments_seen:]:
            self.dmp.symbol(*segment)
        self.segments_seen = len(self.trk.segments)
        end = self.trk.ends[-1]
        self.dmp.burst_end(car.index, end[1], end[2])
        self.flush_back()

        words = {}
        for entry in self.dmp.writes[start:]:
            if entry[0] == desc:
                words[entry[1]] = entry[3]
        code = self.codes[(mc >> 2) & 0xF]
        llr = ldpc.words_to_llr([words[w] for w in range(code.N // 64)])
        vno = window.vno
        cap = next(v.icap for v in self.sc.vnos if v.index == vno)
        result = ldpc.decode(code, llr, cap)
        self.stages['dec'].append((desc, code.directory_entry(), cap))
        self.stages['done'].append((desc, result.iterations, result.clocks, int(result.synd_ok), int(result.crc_ok)))
        self.stages['ldpc_wr'].extend((desc, index, word) for index, word in enumerate(result.words()))
        rec = records.Record(vno=vno, carrier=car.index, sfn=window.sfn, slot=window.slot,
                             modcod=decision.h6 & 7, mod=mc & 3, code=(mc >> 2) & 0xF, long=long_code,
                             sftime=burst.sftime, esno=end[2], timing=burst.acq.timing, freq=freq,
                             iterations=result.iterations, synd_ok=int(result.synd_ok),
                             crc_ok=int(result.crc_ok), clocks=result.clocks,
                             info_bits=np.asarray(result.info_bits[:code.K], dtype=np.uint8))
        self.finished.append((clock_of((burst.track.pos >> 16) + 2), car.index, rec, heard))
        self.stages['rec'].append((desc, rec))
        self.count(vno, records.EVT_RECORD)
        if not result.crc_ok:
            self.count(vno, records.EVT_CRC_FAIL)
        self.count(vno, records.EVT_DEC_ITERS, result.iterations)
        return rec

    def admit_by_quota(self, vno, need, heard):
        """Admission of a VNO whose pages stay held until its stalled responses return (sc.quota_vnos).

        The decision falls within HEADER_LATENCY clocks after the header ends at the ADC in clock `heard`. It uses
        the quota written last before then, and no page of the VNO may be freed before the last decision, so
        every response of the VNO must be held from before its first admission until after its last one.
        """
        config = next(v for v in self.sc.vnos if v.index == vno)
        quota = config.quota
        for clock, _, data in sorted(self.late_writes(lambda a: a == vno_reg(vno, VNO_QUOTA))):
            if heard - CONTROL_MARGIN < clock < heard + HEADER_LATENCY + CONTROL_MARGIN:
                raise ValueError('VNO %d quota written at clock %d, too close to an admission at %d' % (
                    vno, clock, heard))
            if clock < heard:
                quota = data & 0x7F
        stalls = [(clock, clock + clocks) for clock, kind, stalled, clocks, _ in self.controls
                  if kind == 'stall' and stalled == vno]
        if not any(start + CONTROL_MARGIN < heard and heard + HEADER_LATENCY + CONTROL_MARGIN < stop
                   for start, stop in stalls):
            raise ValueError('VNO %d admission at clock %d outside a stall of its responses' % (vno, heard))
        held = self.quota_held
        if self.quota_order.get(vno, -1) > heard:
            raise ValueError('VNO %d admissions out of header order' % vno)
        self.quota_order[vno] = heard
        granted = held.get(vno, 0) + need <= quota
        if granted:
            held[vno] = held.get(vno, 0) + need
        self.quota_log.append((heard, vno, need, quota, granted))
        return granted

    def flush_back(self):
        """Move the trk and dmp outputs of the burst just run into the stage lists."""
        self.stages['trk_seg'].extend(self.trk.segments[len(self.stages['trk_seg']):])
        self.stages['trk_bend'].extend(self.trk.ends[len(self.stages['trk_bend']):])
        self.stages['dmp_wr'].extend((d, w, v) for d, w, _, v in self.dmp.writes[len(self.stages['dmp_wr']):])
        self.stages['dmp_end'].extend(self.dmp.ends[len(self.stages['dmp_end']):])

    def number_records(self):
        """Sequence numbers per VNO in the order the codewords finish demapping."""
        lost = dict(self.sc.lost_records)
        ends = self.control_outcomes()
        flushed = {desc for desc, rec in self.stages['rec'] if ends.get(id(rec)) == 'flushed'}
        for name in ('dec', 'done', 'ldpc_wr', 'rec'):
            self.stages[name] = [entry for entry in self.stages[name] if entry[0] not in flushed]
        for clock, car, rec, _ in sorted(self.finished, key=lambda item: item[0]):
            if ends.get(id(rec)) == 'flushed':
                self.count(rec.vno, records.EVT_RECORD, -1)
                if not rec.crc_ok:
                    self.count(rec.vno, records.EVT_CRC_FAIL, -1)
                self.count(rec.vno, records.EVT_DEC_ITERS, -rec.iterations)
                self.count(rec.vno, records.EVT_DROP['flushed'])
                continue
            if lost.get(rec.vno, 0) > 0:
                # an error response drops the record, and the producer index stays where it was
                lost[rec.vno] -= 1
                self.count(rec.vno, records.EVT_RECORD, -1)
                if not rec.crc_ok:
                    self.count(rec.vno, records.EVT_CRC_FAIL, -1)
                self.count(rec.vno, records.EVT_DROP['bus_error'])
                continue
            previous = self.records.get(rec.vno, [])
            if (previous and previous[-1][1] != car and clock - previous[-1][0] < ORDER_MARGIN
                    and rec.vno not in self.sc.unchecked):
                raise ValueError('VNO %d records of carriers %d and %d finish too close to order' % (
                    rec.vno, previous[-1][1], car))
            rec.seq = len(previous)
            self.records.setdefault(rec.vno, []).append((clock, car, rec))

        # a ring moved while its VNO was drained takes the records that finish demapping after the move
        for clock, addr, data in self.late_writes(lambda a: 0x400 <= a < 0x600 and (a - 0x400) % 0x40 == RING_BASE):
            vno = (addr - 0x400) // 0x40
            first = sum(1 for finish, _, _ in self.records.get(vno, []) if finish < clock)
            log2, stride = self.rings[vno][-1][2:]
            for when, cfg_addr, cfg in self.late_writes(lambda a: a == vno_reg(vno, RING_CFG)):
                if when <= clock:
                    log2, stride = cfg & 0xF, (cfg >> 8) & 0xFF
            self.rings[vno].append((first, data, log2, stride))
        self.records = {vno: [rec for _, _, rec in entries] for vno, entries in self.records.items()}

    # LATE APB ACCESSES

    def late_writes(self, match):
        return [(clock, a, b) for clock, kind, a, b, _ in self.controls if kind == 'write' and match(a)]

    def modcod_table_at(self, heard):
        """MODCOD entries as hdr holds them for a header that ends at the ADC in clock `heard`."""
        for entry in range(8):
            value = self.sc.modcods.get(entry, 0)
            for clock, _, data in self.late_writes(lambda a: a == region(4, entry)):
                if heard - CONTROL_MARGIN < clock < heard + HEADER_LATENCY + CONTROL_MARGIN:
                    raise ValueError('MODCOD %d written at clock %d, too close to a header at %d' % (
                        entry, clock, heard))
                if clock < heard:
                    value = data
            self.hdr.config_write(entry, value)

    def enabled_at(self, vno, clock, latency):
        """VNO_CTRL.EN when an event seen at the ADC in `clock` reaches sch, at most `latency` clocks later."""
        enabled = True
        before = True
        for when, addr, data in sorted(self.late_writes(lambda a: vno_of_control(a) == vno)):
            toggles = bool(data & 1) != before
            before = bool(data & 1)
            if toggles and clock - CONTROL_MARGIN < when < clock + latency + CONTROL_MARGIN:
                raise ValueError('VNO %d enable written at clock %d, too close to an event at %d' % (vno, when, clock))
            if when < clock:
                enabled = before
        return enabled

    def control_outcomes(self):
        """Codewords that a VNO disable flushes, and when each codeword holds its pages.

        Returns {id(record): 'flushed'}. Sets self.holds to (vno, code, pages, begin, end) with the earliest and
        latest clock of the admission and of the release of the pages.
        """
        ends = {}
        self.holds = []
        for v in self.sc.vnos:
            vno = v.index
            switches = sorted((clock, data & 1)
                              for clock, _, data in self.late_writes(lambda a: vno_of_control(a) == vno))
            stalls = [(clock, clock + clocks) for clock, kind, stalled, clocks, _ in self.controls
                      if kind == 'stall' and stalled == vno]
            cons = sorted((clock, data & 0xFFFF)
                          for clock, _, data in self.late_writes(lambda a: a == vno_reg(vno, RING_CONS)))
            entries = 1 << v.ring_log2
            handed = 0
            for finish, _, rec, heard in sorted((f for f in self.finished if f[2].vno == vno), key=lambda f: f[0]):
                pages = 4 if rec.long else 1
                begin = (heard, heard + HEADER_LATENCY)
                if not self.enabled_at(vno, heard, HEADER_LATENCY):
                    raise ValueError('VNO %d admission at clock %d while disabled is not modelled' % (vno, heard))

                # a codeword that finishes demapping while its VNO is disabled is flushed at once
                if not self.enabled_at(vno, finish, HEADER_LATENCY):
                    ends[id(rec)] = 'flushed'
                    self.holds.append((vno, rec.code, pages, begin, (finish, finish + HEADER_LATENCY)))
                    continue

                # queued, then dispatched once its ring has room, unless a disable flushes the queue first
                dispatch = finish
                while handed - self.consumed(cons, dispatch) >= entries:
                    later = [clock for clock, _ in cons if clock > dispatch]
                    dispatch = later[0] if later else None
                    if dispatch is None:
                        break
                off = next((clock for clock, en in switches if not en and clock > finish), None)
                if off is not None and (dispatch is None or dispatch > off + CONTROL_MARGIN):
                    ends[id(rec)] = 'flushed'
                    self.holds.append((vno, rec.code, pages, begin, (off, off + CONTROL_MARGIN)))
                    continue
                if dispatch is None:
                    raise ValueError('VNO %d ring never has room for the codeword at clock %d' % (vno, finish))
                if off is not None and dispatch + DECODE_LATENCY > off - CONTROL_MARGIN:
                    raise ValueError('VNO %d disabled at clock %d while its codeword at %d may be in decoding' % (
                        vno, off, finish))
                handed += 1

                # a record whose responses are held is released when the stall ends
                written = (dispatch, dispatch + DECODE_LATENCY + RELEASE_LATENCY)
                release = written
                for start, stop in stalls:
                    if start <= written[0] and written[1] < stop:
                        release = (stop, stop + RELEASE_LATENCY)
                    elif start < written[1] and written[0] < stop:
                        release = (written[0], max(written[1], stop + RELEASE_LATENCY))
                self.holds.append((vno, rec.code, pages, begin, release))
        return ends

    @staticmethod
    def consumed(cons, clock):
        value = 0
        for when, data in cons:
            if when <= clock:
                value = data
        return value

    def held_at(self, clock, match):
        """Holds that surely cover `clock`, or ValueError when one may or may not."""
        held = []
        for hold in self.holds:
            if not match(hold):
                continue
            begin, end = hold[3], hold[4]
            if begin[1] + CONTROL_MARGIN <= clock < end[0] - CONTROL_MARGIN:
                held.append(hold)
            elif not (clock + CONTROL_MARGIN < begin[0] or clock - CONTROL_MARGIN >= end[1]):
                raise ValueError('clock %d too close to the admission or release of a VNO %d codeword' % (
                    clock, hold[0]))
        return held

    # CODE TABLE

    def default_directory(self, index):
        """DIR_BASE, DIR_SHAPE and DIR_EDGES of a default code."""
        code = self.codes[index]
        return [code.base, len(code.layers) | (code.cols << 8) | (code.kcols << 16), code.edges]

    def code_table_at(self, heard):
        """Directory words as hdr holds them for a header that ends at the ADC in clock `heard`, and the
        matrix words written by then. Every late write is taken as accepted here, and resolve_controls
        makes sure that a refused one changes nothing."""
        running = {index: self.default_directory(index) for index in self.sc.code_indices}
        words = {index: list(entry) for index, entry in running.items()}
        rows = set(self.configured_rows)
        for clock, addr, data in sorted(self.late_writes(lambda a: a >> 16 == 5)):
            word = (addr & 0xFFFF) >> 2
            if word < 0x1000:
                if clock < heard:
                    rows.add(word)
                continue
            index, slot = (word - 0x1000) // 4, word & 3
            if index >= codes.NCODE or slot == 3:
                continue
            value = data & DIR_FIELD_MASKS[slot]
            entry = running.setdefault(index, [0, 0, 0])
            if entry[slot] == value:
                continue
            entry[slot] = value
            if heard - CONTROL_MARGIN < clock < heard + HEADER_LATENCY + CONTROL_MARGIN:
                raise ValueError('directory entry %d changed at clock %d, too close to a header at %d' % (
                    index, clock, heard))
            if clock < heard:
                words.setdefault(index, [0, 0, 0])[slot] = value
        for index in range(codes.NCODE):
            base, shape, _ = words.get(index, (0, 0, 0))
            self.hdr.directory[index] = (base | (shape & 0x7F) << codes.DIR_LAYERS_LSB
                                         | ((shape >> 8) & 0x7F) << codes.DIR_COLS_LSB
                                         | ((shape >> 16) & 0x7F) << codes.DIR_KCOLS_LSB)
        return words, rows

    def check_code_loaded(self, index, directory, rows, heard):
        """The decoder model runs the default code, so an admitted code must be loaded as that code."""
        code = self.codes.get(index)
        if code is None or directory.get(index) != self.default_directory(index):
            raise ValueError('header at clock %d admitted on directory entry %d, which does not hold its default '
                             'code, and that is not modelled' % (heard, index))
        if not all(code.base + offset in rows for offset in range(code.edges)):
            raise ValueError('header at clock %d admitted on code %d before its matrix words are written' % (
                heard, index))

    def matrix_word(self, word):
        """Matrix word of the default code that covers address `word`, None where no code does."""
        for code in self.codes.values():
            if code.base <= word < code.base + code.edges:
                return code.matrix_words()[word - code.base]
        return None

    def resolve_controls(self, script):
        """Expected answers of the late accesses: refused code writes, DRAINED and the pages held."""
        directory = {index: self.default_directory(index) for index in self.sc.code_indices}
        for clock, kind, addr, value, line in self.controls:
            if kind == 'write' and addr >> 16 == 5:
                word = (addr & 0xFFFF) >> 2
                if word >= 0x1000 + 4 * codes.NCODE:
                    raise ValueError('code table word %x is outside the matrix and the directory' % word)
                if word >= 0x1000:
                    index, slot = (word - 0x1000) // 4, word & 3
                    refused = slot == 3 or self.held_at(clock, lambda h: h[1] == index)
                else:
                    refused = self.held_at(clock, lambda h: self.codes[h[1]].base <= word
                                           < self.codes[h[1]].base + self.codes[h[1]].edges)
                if refused:
                    script.lines[line] = 'WE %05x %08x' % (addr, value & 0xFFFFFFFF)
                if word >= 0x1000 and slot != 3:
                    entry = directory.setdefault(index, [0, 0, 0])
                    masked = value & DIR_FIELD_MASKS[slot]
                    if refused and masked != entry[slot]:
                        raise ValueError('directory word %x refused with new contents, which is not modelled' % word)
                    entry[slot] = masked
                elif word < 0x1000 and not refused and value != self.matrix_word(word):
                    raise ValueError('matrix word %x written with other contents than its default code, which is '
                                     'not modelled' % word)
            elif kind == 'read':
                vno, offset = (addr - 0x400) // 0x40, (addr - 0x400) % 0x40
                if not 0x400 <= addr < 0x600 or offset not in (VNO_STATUS, VNO_PAGES):
                    raise ValueError('no model value for a late read of %05x' % addr)
                held = self.held_at(clock, lambda h: h[0] == vno)
                if offset == VNO_STATUS:
                    data = 0 if held else 1 << 9
                else:
                    data = sum(h[2] for h in held)
                script.lines[line] = 'R %05x %08x %08x' % (addr, data, value)


def estimate_clocks(l0):
    """lre estimate time from the last preamble symbol."""
    half = l0 // 2
    return sum(l0 - m0 for m0 in range(1, half + 1, 8)) + half + 81


def admission_overruns(sc, detected, regions):
    """Detected bursts whose first payload word is overwritten before their admission.

    Preambles are taken in the order their headers are collected. Each one waits for one of det's
    two credits, fills an lre buffer in L0 clocks, is estimated after the one before it and is sent
    again before its credit returns. The admission follows the header, which trails that re-sent run.
    """
    carriers = {c.index: c for c in sc.carriers}
    chain = []
    for key, (c, w, burst, store, clock_of) in enumerate(detected):
        last_header = burst.track.positions[-1] >> 16
        chain.append((clock_of(last_header + 3), key))
    chain.sort()

    credits = [0, 0]
    det_free = engine_free = resend_free = 0
    started = []
    aborts = set()
    for header_end, key in chain:
        c, w, burst, store, clock_of = detected[key]
        car = carriers[c]
        l0 = car.l0
        run_start = max(header_end, heapq.heappop(credits), det_free)
        det_free = run_start + l0
        done = max(run_start + l0, engine_free) + estimate_clocks(l0)
        engine_free = done
        resend_free = max(done, resend_free) + 6 + l0
        heapq.heappush(credits, resend_free + 1)
        admit_low = done + 6 + l0 + 32
        admit_high = admit_low + 32 + ADMIT_SLACK

        # sample n lies in word n // 4, overwritten once word n // 4 + size is written
        size = regions[c][1]

        def overwritten(n):
            newer = 4 * (n // 4 + size) + 3
            return clock_of(newer + 1) if newer + 1 < store.count else None

        payload_lost = overwritten((burst.track.pos >> 16) - 2)
        win = search_halfwidth(car)
        span_end = clock_of(det.span(burst.acq.n_det - burst.acq.tau, l0, win)[1] + 1)
        engine = 2 * l0 + 4 * win + 30
        collect_lost = overwritten((burst.acq.pos0 >> 16) - 2)
        if collect_lost is not None and collect_lost < span_end + engine + TIMING_MARGIN:
            raise ValueError('carrier %d slot %d: the preamble may be overwritten before it is collected' % (c, w.slot))

        if payload_lost is not None and payload_lost + TIMING_MARGIN <= admit_low:
            if any(begun + RUN_ORDER_MARGIN >= header_end for begun in started):
                raise ValueError('carrier %d slot %d: an earlier preamble may follow this one' % (c, w.slot))
            aborts.add(key)
        elif payload_lost is not None and payload_lost < admit_high + TIMING_MARGIN:
            raise ValueError('carrier %d slot %d: payload overwritten %d clocks after the header, admission %d to %d'
                             % (c, w.slot, payload_lost - header_end, admit_low - header_end,
                                admit_high - header_end))
        started.append(run_start)
    return aborts


ENGINE_FAST = 0.75          # fraction of the datapath note's clocks per window that the engine surely needs
ENGINE_SLOW = 1.5           # multiple of them that it surely does not exceed, buffer waits included
ENGINE_MARGIN = 50          # clocks by which an engine pick or an overwrite must be clear


def engine_clocks(car, found):
    """Bounds on the acquisition engine's clocks for one window, which needs about 2 L0 + 4W + 19 clocks without
    and 2 L0 + 4W + 53 with a detection (det note, acquisition engine)."""
    nominal = 2 * car.l0 + 4 * search_halfwidth(car) + (53 if found else 19)
    return int(nominal * ENGINE_FAST), int(np.ceil(nominal * ENGINE_SLOW))


def sample_latency(car):
    """Clocks from the ADC clock that clock_of gives for a sample to its word write, at most."""
    return 6 + 6 * car.decim() + mf.PIPE_LATENCY + mf.max_gap(mf.entries_needed(car.rate)) + 8


def engine_overruns(sc, queues, regions):
    """Opened windows that det's acquisition engine surely reaches after their oldest span word is overwritten.

    queues holds per carrier its opened windows in queue order as (key, p0, arrival, clock_of, earlier, found),
    earlier being the on-air end clock of the window two places ahead when both windows ahead may hold a burst,
    or None, and found whether the window detects a burst when it does not overrun. The engine takes one head window at a
    time, round robin after the carrier served last, among those whose span is written (det note). Each window
    takes between engine_clocks bounds, so every pick is found as a range of clocks. A pick that the range
    could change, and a window that the range leaves between overrun and not, raise ValueError.
    Returns the keys of the windows that overrun.
    """
    carriers = {c.index: c for c in sc.carriers}
    heads = {c: 0 for c in queues}
    info = {}
    for c, entries in queues.items():
        car = carriers[c]
        win = search_halfwidth(car)
        size = regions[c][1]
        lat = sample_latency(car)
        for key, p0, arrival, clock_of, earlier, found in entries:
            s0, s1 = det.span(p0, car.l0, win)
            written = clock_of(4 * (s1 // 4) + 3)
            # the oldest span word is overwritten once the word `size` words after it is written
            lost = clock_of(4 * (s0 // 4 + size) + 3)
            after = clock_of(4 * (s0 // 4 + 1 + size) + 3)
            lost = (lost, lost + lat) if s0 >= 0 else (-1, -1)
            after = (after, after + lat) if s0 >= 0 else (-1, -1)
            # A region shorter than the span loses the oldest word no later than the write that completes the
            # span, so the window is picked as partly overwritten and overruns whatever the engine's clocks.
            short = s0 >= 0 and s0 // 4 + size <= s1 // 4
            if short:
                written = min(written, lost[0])
            ready = (max(arrival, written), max(arrival, written + lat))
            if earlier is not None and earlier + HEADER_LATENCY + ENGINE_MARGIN > ready[0]:
                raise ValueError('carrier %d: a detected burst may still wait in the burst slot when a window is '
                                 'ready at clock %d, the burst two ahead ending on air at %d' % (c, ready[0], earlier))
            info[key] = (c, ready, lost, after, short, found)
    free = (0, 0)
    last = None                 # the engine's round robin position after reset is not specified
    overruns = set()
    served = {}
    del sc.engine_log[:]
    order = sorted(queues)

    def rr(candidates):
        if last is None:
            return candidates[0] if len(candidates) == 1 else None
        return min(candidates, key=lambda c: (c - last - 1) % 8)

    while any(heads[c] < len(queues[c]) for c in order):
        waiting = [c for c in order if heads[c] < len(queues[c])]
        ready_of = {c: info[queues[c][heads[c]][0]][1] for c in waiting}
        t_lo = max(free[0], min(ready_of[c][0] for c in waiting))
        t_hi = max(free[1], min(ready_of[c][1] for c in waiting))
        # heads surely ready at the earliest pick, and heads possibly ready at the latest
        surely = [c for c in waiting if ready_of[c][1] + ENGINE_MARGIN <= t_lo]
        maybe = [c for c in waiting if ready_of[c][0] <= t_hi + ENGINE_MARGIN]
        if rr(maybe) is None or (surely and rr(surely) != rr(maybe)) or (not surely and len(maybe) != 1):
            raise ValueError('acquisition engine pick between clocks %d and %d after carrier %s, heads ready at %s' % (
                t_lo, t_hi, last, ', '.join('%d: %d..%d' % (c, ready_of[c][0], ready_of[c][1]) for c in maybe)))
        sure = rr(maybe)
        c = sure
        key = queues[c][heads[c]][0]
        _, ready, lost, after, short, found = info[key]
        start = (max(t_lo, ready[0]), max(t_hi, ready[1]))
        fast, slow = engine_clocks(carriers[c], found)
        if short or start[0] >= lost[1] + ENGINE_MARGIN:
            overruns.add(key)
            fast = 1
        elif start[1] + slow + ENGINE_MARGIN > lost[0]:
            raise ValueError('carrier %d window %s: engine from clock %d to %d, oldest span word overwritten at '
                             '%d to %d' % (c, key, start[0], start[1] + slow, lost[0], lost[1]))
        free = (start[0] + fast, start[1] + slow)
        sc.engine_log.append((c, key, ready, start, free, lost, key in overruns, after))
        served[key] = free[1]
        heads[c] += 1
        last = c
    # a window leaves its queue when the engine has taken it, so the queue is full only with four not yet done
    for c, entries in queues.items():
        for index, (key, _, arrival, _, _, _) in enumerate(entries):
            held = sum(1 for other in entries[:index] if served[other[0]] + ENGINE_MARGIN > arrival)
            if held >= det.QUEUE_DEPTH:
                raise ValueError('carrier %d window %s may meet a full queue' % (c, key))
    return overruns


def superframe_index(window, strobe_times, first_timestamp=0):
    """Running index of the superframe whose scan issued the window."""
    return max(n for n, time in strobe_times.items()
               if (time - FIRST_TIMESTAMP - first_timestamp) % TIME_MODULO <= window.strobe_clock)


def engine_queues(sc, front, per_carrier, strobe_times, spans, uw_table):
    """The windows that join det's queues, per carrier in order, as engine_overruns takes them."""
    carriers = {c.index: c for c in sc.carriers}
    queues = {}
    for c, windows in per_carrier.items():
        car = carriers[c]
        store, markers, clock_of = front[c]
        if spans.get(c):
            raise ValueError('engine_overruns does not model a carrier disable')
        entries, ends, found_before = [], [], []
        for w in sorted(windows, key=lambda item: (item.strobe_clock, item.due, item.slot)):
            # engine_overruns checks that no window meets a full queue
            arrival = w.strobe_clock + max(w.due, 1) + 1
            number = superframe_index(w, strobe_times, sc.first_timestamp)
            p0 = det.nominal_position(markers[number], w.start, filter_delay_samples(car))
            # A window waits while the burst of the window ahead is detected and has not started, because the burst
            # of the window two places ahead, also detected, holds the context until its slot has ended on air.
            # Detection is taken here without overruns, which can only clear it.
            win = search_halfwidth(car)
            found = det.span(p0, car.l0, win)[0] >= 0 and det.acquire(
                store.ri, store.rq, p0, car.l0, win, uw_table[car.uwsel], sc.eta).detect
            earlier = ends[-2] if len(ends) >= 2 and found_before[-1] and found_before[-2] else None
            found_before.append(found)
            ends.append(int(w.strobe_clock + (w.start + w.len + win) * car.clocks_per_symbol + pipeline_delay(car)))
            entries.append((id(w), p0, arrival, clock_of, earlier, found))
        queues[c] = entries
    return queues


def window_epoch(c, w, issue, spans):
    """The epoch of carrier c in which a window reaches det, at clock `issue`.

    spans holds the carrier's disables in order as (disable clock, first clock of the next epoch or None, that
    epoch). Returns the epoch's index, its first clock (None for the first epoch of the phase) and the next
    disable clock, or None when the window reaches det while the carrier is disabled."""
    start, index = None, 0
    for off, on, _ in spans:
        if abs(issue - off) < TIMING_MARGIN:
            raise ValueError('carrier %d slot %d: window too close to the carrier disable' % (c, w.slot))
        if issue < off:
            return index, start, off
        if on is not None and abs(issue - on) < TIMING_MARGIN:
            raise ValueError('carrier %d slot %d: window too close to the carrier enable' % (c, w.slot))
        if on is None or issue < on:
            return None
        start, index = on, index + 1
    return index, start, None


def receive(sc, front, back, plan_windows, strobe_times, uw_table, spans=None):
    """det on every window in plan order per carrier, then the back end.

    spans gives per carrier its disables in the last phase, each with the clock and the front end of the epoch
    that an aimed enable starts (see window_epoch)."""
    carriers = {c.index: c for c in sc.carriers}
    spans = spans or {}
    per_carrier = {}
    for vno_windows in plan_windows:
        for w in vno_windows:
            per_carrier.setdefault(w.car, []).append(w)
    outcomes = []
    detected = []
    overruns = set()
    if sc.engine_schedule:
        overruns = engine_overruns(sc, engine_queues(sc, front, per_carrier, strobe_times, spans, uw_table),
                                   carrier_regions(sc))
    for c, windows in per_carrier.items():
        car = carriers[c]
        win = search_halfwidth(car)
        fdelay = filter_delay_samples(car)
        epochs = [front[c]] + [epoch for _, on, epoch in spans.get(c, []) if on is not None]
        current = 0
        end_previous = None
        queued = []               # earliest clock at which each queued window leaves
        for w in sorted(windows, key=lambda item: (item.strobe_clock, item.due, item.slot)):
            issue = w.strobe_clock + max(w.due, 1)
            place = window_epoch(c, w, issue, spans.get(c, []))
            if place is None:
                back.count(w.vno, records.EVT_DROP['carrier_disabled'])
                outcomes.append((w, 'carrier_disabled'))
                continue
            index, start, off = place
            if index != current:
                # E(c) is unset while the carrier is disabled
                current, end_previous = index, None
            store, markers, clock_of = epochs[index]
            number = superframe_index(w, strobe_times, sc.first_timestamp)
            # The epoch marks only strobes on its own ADC lines. An enable whose first access clock is the strobe's
            # clock starts the epoch a line after it, and det sees the pulse in the first clock of the enable,
            # which leaves the entry missed as well.
            missed = start is not None and number not in markers
            p0 = None if missed else det.nominal_position(markers[number], w.start, fdelay)
            s0 = None if missed else p0 - 2 * win - 1

            # a window that meets a full queue is refused on arrival
            arrival = w.strobe_clock + max(w.due, 1) + 1
            if not sc.engine_schedule and any(abs(leave - arrival) < CONTROL_MARGIN for leave in queued):
                raise ValueError('window %d of VNO %d arrives too close to a window leaving the queue' % (
                    w.slot, w.vno))
            if not sc.engine_schedule and sum(1 for leave in queued if leave > arrival) >= det.QUEUE_DEPTH:
                back.count(w.vno, records.EVT_DROP['plan_conflict'])
                outcomes.append((w, 'plan_conflict'))
                continue
            back.count(w.vno, records.EVT_WINDOW)
            if missed:
                # its strobe came while the carrier was disabled, so the marker entry stays missed and the
                # engine drops the window as soon as it reaches the head
                back.count(w.vno, records.EVT_DROP['carrier_disabled'])
                outcomes.append((w, 'carrier_disabled'))
                queued.append(max([arrival] + queued[-1:]))
                continue
            written = clock_of(det.span(p0, car.l0, win)[1] + 1)
            if off is not None and arrival + TIMING_MARGIN < off < written - TIMING_MARGIN:
                # still waiting for its span at the disable, which drops every queued window
                back.count(w.vno, records.EVT_DROP['carrier_disabled'])
                outcomes.append((w, 'carrier_disabled'))
                queued.append(max([arrival, off] + queued[-1:]))
                continue
            if off is not None and issue + w.len * car.clocks_per_symbol > off:
                raise ValueError('carrier %d slot %d: window too close to the carrier disable' % (c, w.slot))
            queued.append(max([arrival, written] + queued[-1:]))
            if end_previous is not None and s0 < end_previous:
                back.count(w.vno, records.EVT_DROP['plan_conflict'])
                outcomes.append((w, 'plan_conflict'))
                continue
            if det.span(p0, car.l0, win)[0] < 0 or id(w) in overruns:
                back.count(w.vno, records.EVT_DROP['overrun'])
                outcomes.append((w, 'overrun'))
                continue
            acq = det.acquire(store.ri, store.rq, p0, car.l0, win, uw_table[car.uwsel], sc.eta)
            if not acq.detect:
                back.count(w.vno, records.EVT_DROP['no_detect'])
                outcomes.append((w, 'no_detect'))
                continue
            back.count(w.vno, records.EVT_DETECT)
            end_previous = acq.n_det + 2 * car.l0
            window = det.Window(c, w.vno, w.slot, w.start, w.len, w.mcmask, w.sfn)
            track = det.Track(store.ri, store.rq, acq.pos0, car.l0, car.loop)
            burst = det.Burst(window, acq, car.l0, uw_table[car.uwsel], strobe_times[number], track)
            det.collect(burst)
            detected.append((c, w, burst, store, clock_of))

    if sc.engine_schedule and any(outcome == 'plan_conflict' for _, outcome in outcomes):
        raise ValueError('windows dropped as plan conflict skip the engine, which engine_overruns does not model: %s' % (
            ', '.join('carrier %d VNO %d slot %d' % (w.car, w.vno, w.slot) for w, o in outcomes if o == 'plan_conflict')))
    aborts = admission_overruns(sc, detected, carrier_regions(sc))
    for key, (c, w, burst, store, clock_of) in enumerate(detected):
        rec = back.burst(burst, burst.window, carriers[c], clock_of, abort=key in aborts)
        if key in aborts:
            outcomes.append((w, 'overrun after admission'))
        else:
            outcomes.append((w, 'record' if rec is not None else 'rejected'))
    back.number_records()
    return outcomes


# PLAN WRITES AT A STROBE
# The last write of an entry is aimed at clock j from the clock in which the port takes strobe n, the others
# go STROBE_LEAD clocks ahead. The scenario decides from the specification on which side of the strobe btp
# takes the aimed write, because the model has no clocks finer than its events.
STROBE_LEAD = 100


def strobe_write_events(sc, number, strobes, priority):
    return [(strobes[n] - STROBE_LEAD, priority + k, ('aim', n, writes, j, before, lines))
            for k, (index, n, writes, j, before, lines) in enumerate(sc.strobe_writes) if index == number]


def strobe_write(plan_model, script, when, strobes, action, late):
    _, n, writes, j, before, lines = action
    plan_model.clock = when
    for addr, data in writes[:-1]:
        err, _ = plan_model.access(True, addr, data)
        script.write(region(2, addr), data, expect_err=bool(err))
    addr, data = writes[-1]
    line = 'WS %x %05x %08x %d ' % (strobes[n], region(2, addr), data, j)
    if before:
        err, _ = plan_model.access(True, addr, data)
        script.lines.append(line + '%x' % int(bool(err)))
    else:
        # PSLVERR is known once the model has taken the strobe
        late.setdefault(n, []).append((addr, data, len(script.lines), line))
        script.lines.append(None)
    script.lines.extend(lines)


# CARRIER DISABLES AND AIMED ENABLES

def pulse_clocks(sc, number, strobes):
    """The carrier pulses of a phase as (disable line, first line of the new epoch, carrier), as for an aimed
    enable."""
    return [(strobes[n] + j + 1, strobes[n] + j + clocks + 1, c)
            for index, n, c, j, clocks in sc.carrier_pulses if index == number]


def carrier_restarts(sc, strobes):
    """Per carrier, the disables of the last phase as (disable clock, first clock of the next epoch or None)."""
    last = len(sc.phases) - 1
    symbol_clocks = max(c.clocks_per_symbol for c in sc.carriers)
    changes = {}
    for index, after, addr, data in sc.late_writes:
        for car in sc.carriers:
            if index != last or addr != car_reg(car.index, CAR_CTRL):
                continue
            if data & 1:
                raise ValueError('carrier %d is enabled by a write whose clock the APB timing decides, so its epoch '
                                 'is unknown; aim the enable at a strobe (strobe_enables)' % car.index)
            changes.setdefault(car.index, []).append((strobes[0] + int(after * symbol_clocks), 0))
    for index, n, c, j in sc.strobe_enables:
        if index == last:
            # The enable takes effect at the end of its first access clock P + j, so the ddc takes the ADC line
            # of the next clock as sample 0 of the new epoch.
            changes.setdefault(c, []).append((strobes[n] + j + 1, 1))
    for off, on, c in pulse_clocks(sc, last, strobes):
        changes.setdefault(c, []).extend([(off, 0), (on, 1)])
    restarts = {}
    for c, events in changes.items():
        events.sort()
        if [en for _, en in events] != [k & 1 for k in range(len(events))]:
            raise ValueError('carrier %d: disables and enables do not alternate from a disable' % c)
        offs = [clock for clock, en in events if not en]
        ons = [clock for clock, en in events if en] + [None]
        restarts[c] = list(zip(offs, ons))
    return restarts


# TOP

def plan_clocks(sc, phase, first_valid):
    """Strobe clocks of the phase and the clock after which no burst sample is left."""
    carriers = {c.index: c for c in sc.carriers}
    period = phase.superframe_symbols * max(c.clocks_per_symbol for c in sc.carriers)
    strobes = [first_valid + SETTLE + int(round(n * period)) for n in range(len(phase.plans))]
    last = max(gen.place_time(strobes[n], s, carriers[s.carrier]) + s.length * carriers[s.carrier].clocks_per_symbol
               for n, plan in enumerate(phase.plans) for s in plan)
    return strobes, int(last) + 3000


def run(sc, out):
    rng = gen.rng_for('scenario/' + (sc.stimulus or sc.name))
    code_table = codes.load()
    code_table.update((code.index, code) for code in sc.loaded_codes)
    uw_table = gen.uw_table('uw_table')
    script = Script()
    script.axi_ready(sc.axi_ready)

    # configuration and time line of every phase
    layouts = []
    clock = 10
    preset = set()
    for number, phase in enumerate(sc.phases):
        plan_model = btp.Btp()
        config_clocks = configure(sc, phase, script, plan_model, uw_table, code_table, preset)
        preset = set()
        first_valid = clock + config_clocks + LEAD_MARGIN
        script.wait(first_valid - LEAD_MARGIN // 2)
        strobes, last_sample = plan_clocks(sc, phase, first_valid)
        symbol_clocks = max(c.clocks_per_symbol for c in sc.carriers)
        events = [(clock, 0, ('strobe', n)) for n, clock in enumerate(strobes)]
        if phase.swap_each:
            events += [(clock + 400, 1, ('plan', n + 1)) for n, clock in enumerate(strobes[:-1])]
        events += [(strobes[0] + int(after * symbol_clocks), 2, ('stall', vno, clocks))
                   for index, after, vno, clocks in sc.stalls if index == number]
        events += [(strobes[0] + int(after * symbol_clocks), 3, ('write', addr, data))
                   for index, after, addr, data in sc.late_writes if index == number]
        events += [(strobes[0] + int(after * symbol_clocks), 4, ('berr', vno, responses))
                   for index, after, vno, responses in sc.bus_errors if index == number]
        events += [(strobes[0] + int(after * symbol_clocks), 5, ('read', addr, mask))
                   for index, after, addr, mask in sc.late_reads if index == number]
        events += [(strobes[0] + int(after * symbol_clocks), 6 + k, ('ops', lines))
                   for k, (index, after, lines) in enumerate(sc.late_ops) if index == number]
        events += strobe_write_events(sc, number, strobes, 6 + len(sc.late_ops))
        events += [(strobes[n] + min(j, 0) - STROBE_LEAD, 6 + len(sc.late_ops) + len(sc.strobe_writes) + k,
                    ('enable', n, c, j)) for k, (index, n, c, j) in enumerate(sc.strobe_enables) if index == number]
        first = 6 + len(sc.late_ops) + len(sc.strobe_writes) + len(sc.strobe_enables)
        events += [(strobes[n] + j - STROBE_LEAD, first + k, ('pulse', n, c, j, clocks))
                   for k, (index, n, c, j, clocks) in enumerate(sc.carrier_pulses) if index == number]
        controls = []
        late = {}
        for when, _, action in sorted(events):
            if action[0] == 'strobe':
                plan_model.clock = when
                plan_model.strobe((action[1] + 1) & 3)
                for addr, data, index, line in late.pop(action[1], []):
                    err, _ = plan_model.access(True, addr, data)
                    script.lines[index] = line + '%x' % int(bool(err))
                continue
            script.wait(when)
            if action[0] == 'stall':
                script.stall(action[1], action[2])
                controls.append((when, 'stall', action[1], action[2], None))
            elif action[0] == 'write':
                controls.append((when, 'write', action[1], action[2], len(script.lines)))
                script.write(action[1], action[2])
                plan_model.clock = when
                vno_enable_write(plan_model, action[1], action[2])
            elif action[0] == 'read':
                # the expected value comes from the receiver model below
                controls.append((when, 'read', action[1], action[2], len(script.lines)))
                script.read(action[1], 0, action[2])
            elif action[0] == 'berr':
                script.bus_error(action[1], action[2])
            elif action[0] == 'ops':
                # testbench operations written as they stand (interrupt checks, polls, holds)
                script.lines.extend(action[1])
            elif action[0] == 'aim':
                strobe_write(plan_model, script, when, strobes, action, late)
            elif action[0] == 'enable':
                _, n, c, j = action
                car = next(car for car in sc.carriers if car.index == c)
                script.lines.append('WS %x %05x %08x %d 0' % (strobes[n], car_reg(c, CAR_CTRL), car_ctrl(car, 1), j))
            elif action[0] == 'pulse':
                _, n, c, j, clocks = action
                car = next(car for car in sc.carriers if car.index == c)
                script.lines.append('WP %x %05x %08x %08x %d %d' % (strobes[n], car_reg(c, CAR_CTRL), car_ctrl(car, 0),
                                                                   car_ctrl(car, 1), j, clocks))
            else:
                plan_model.clock = when
                load_plan(sc, phase, action[1], script, plan_model, phase.swap_vnos)
        if late:
            raise ValueError('writes aimed after strobes %s that the phase does not reach' % sorted(late))
        if number + 1 < len(sc.phases):
            end_valid = strobes[0] + int(sc.reset_after * max(c.clocks_per_symbol for c in sc.carriers))
            script.wait(end_valid)
            if sc.reset_accesses:
                kind, at, addr, data = sc.reset_accesses[number]
                script.reset_access(sc.reset_clocks, at, kind, addr, data)
                if kind == 'write':
                    script.read(addr, data)
                    preset = {addr}
            else:
                script.reset(sc.reset_clocks)
            clock = end_valid + sc.reset_clocks + 10
        else:
            end_valid = last_sample + TAIL
            clock = end_valid
        layouts.append((phase, plan_model, first_valid, strobes, end_valid))
    total = clock

    # samples on air
    timeline = np.zeros(total, dtype=np.complex128)
    valid = np.zeros(total, dtype=np.int64)
    strobe = np.zeros(total, dtype=np.int64)
    for phase, plan_model, first_valid, strobes, end_valid in layouts:
        valid[first_valid:end_valid] = 1
        strobe[strobes] = 1
        # a phase cut short by a reset stops its transmitters too, so no burst overlaps the next phase
        synthesize(sc, phase, timeline, rng, code_table, uw_table, first_valid, strobes, end_valid)
    bands = [(c.centre, sc.noise_band * c.rate) for c in sc.carriers]
    timeline = channel.add_band_noise(timeline, sc.noise_sigma, bands, rng)
    adc_i, adc_q = channel.to_adc(timeline)
    adc_i[valid == 0] = 0
    adc_q[valid == 0] = 0
    if sc.checking:
        from . import check
        return check.predict(sc, out, layouts, script, adc_i, adc_q, valid, strobe, code_table, uw_table)

    # receiver on the last phase, the one whose records are checked
    phase, plan_model, first_valid, strobes, end_valid = layouts[-1]
    back = BackEnd(sc, code_table)
    back.controls = controls
    front = front_end(sc, adc_i, adc_q, first_valid, end_valid, strobes, back.stages)
    strobe_times = {n: (clock + FIRST_TIMESTAMP + sc.first_timestamp) % TIME_MODULO for n, clock in enumerate(strobes)}
    spans = {}
    for c, pairs in carrier_restarts(sc, strobes).items():
        car = next(car for car in sc.carriers if car.index == c)
        spans[c] = [(off, on, None if on is None else carrier_epoch(car, adc_i, adc_q, on, end_valid, strobes,
                                                                    back.stages)) for off, on in pairs]
    outcomes = receive(sc, front, back, plan_model.windows, strobe_times, uw_table, spans)
    back.resolve_controls(script)
    for vno_windows in plan_model.windows:
        back.stages['win'].extend((w.vno, w.car, w.slot, w.start, w.len, w.mcmask, w.sfn) for w in vno_windows)
        for w in vno_windows:
            if w.ooo:
                back.count(w.vno, records.EVT_OUT_OF_ORDER)

    write_files(sc, out, adc_i, adc_q, valid, strobe, script, back)
    if sc.check:
        sc.check(sc, outcomes, back)
    if sc.target:
        bursts = sum(send.present for sends in phase.sends for send in sends)
        with open(os.path.join(out, 'target.txt'), 'w') as handle:
            handle.write('%s %d %d %d %s\n' % (sc.target[0], bursts, strobes[0], end_valid - TAIL,
                                               ' '.join(str(value) for value in sc.target[1:])))
    return outcomes, back


def write_files(sc, out, adc_i, adc_q, valid, strobe, script, back):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, 'adc.txt'), 'w') as handle:
        i16 = adc_i & 0xFFFF
        q16 = adc_q & 0xFFFF
        handle.writelines('%x %04x %04x %x\n' % row for row in zip(valid, i16, q16, strobe))
    with open(os.path.join(out, 'apb.txt'), 'w') as handle:
        handle.write('\n'.join(script.lines) + '\n')
    with open(os.path.join(out, 'records.txt'), 'w') as handle:
        # the mask comes first, because the testbench applies it to the records that follow
        handle.write('MASK %s\n' % ' '.join('%016x' % m for m in META_MASK))
        for vno in sorted(back.records):
            if vno in sc.unchecked:
                continue
            for rec in back.records[vno]:
                handle.write('%x %x %s\n' % (vno, rec.seq, ' '.join('%016x' % w for w in records.beats(rec))))
    # every record that an unchecked VNO may write, found in its ring by carrier, superframe and slot
    with open(os.path.join(out, 'candidates.txt'), 'w') as handle:
        handle.write('MASK %s\n' % ' '.join('%016x' % m for m in META_MASK))
        for vno in sc.unchecked:
            for rec in back.records.get(vno, []):
                handle.write('%x %x %s\n' % (vno, rec.seq, ' '.join('%016x' % w for w in records.beats(rec))))
    with open(os.path.join(out, 'stats.txt'), 'w') as handle:
        for v in sc.vnos:
            if v.index in sc.unchecked:
                continue
            for k in range(records.NSTAT):
                if k == records.EVT_DEC_CLOCKS:
                    continue
                handle.write('%x %x %x\n' % (v.index, k, back.stats.get((v.index, k), 0)))
    with open(os.path.join(out, 'ring.txt'), 'w') as handle:
        for v in sc.vnos:
            for first, base, log2, stride in back.rings[v.index]:
                handle.write('%x %x %x %x %x\n' % (v.index, base, log2, stride, first))
    if sc.power_on_read:
        with open(os.path.join(out, 'power_on.txt'), 'w') as handle:
            handle.write('%x %05x %08x ffffffff\n' % sc.power_on_read)
    if sc.first_timestamp:
        with open(os.path.join(out, 'timestamp.txt'), 'w') as handle:
            handle.write('%012x\n' % ((FIRST_TIMESTAMP + sc.first_timestamp) % TIME_MODULO))
    # Gap clocks carry no sample and no time stamp, so the records stay those of the stream without them.
    if sc.adc_gaps:
        with open(os.path.join(out, 'adc_gaps.txt'), 'w') as handle:
            handle.write('%d %d %s\n' % sc.adc_gaps)


# NAMED SCENARIOS

def _qpsk_carrier(amplitude=12000.0):
    return gen.Carrier(index=0, rate=1e6, centre=5.3125e6, rolloff=1, uwsel=1, l0=64, win=16, loop=0xA5,
                       amplitude=amplitude)


def _impairment(rng, esno=20.0):
    return channel.Impairment(esno_db=esno, freq_hz=float(rng.uniform(-3000, 3000)), phase=float(rng.uniform(0, 6.28)),
                              timing=float(rng.uniform(-0.3, 0.3)))


def one_carrier_qpsk():
    rng = gen.rng_for('one_carrier_qpsk/impairments')
    car = _qpsk_carrier()
    vno = Vno(1, ring_base=0x10000000, ring_stride=3)
    modcods = {3: (1 << 16) | (1 << 2) | 0}      # QPSK, code n1536_r1_2, short
    plan = [gen.Slot(0, 1, 16, 940, 0x08), gen.Slot(0, 1, 944, 940, 0x08)]
    phase = Phase(superframe_symbols=1880, plans=[plan, plan],
                  sends=[[Transmit(impairment=_impairment(rng)) for _ in plan] for _ in range(2)])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    # responses of the first record held back while the second burst arrives
    return Scenario('one_carrier_qpsk', [car], [vno], modcods, [1], [phase], noise_sigma=sigma, axi_ready=50,
                    stalls=[(0, 980, 1, 4000)])


def random_init():
    """one_carrier_qpsk under another simulator seed, so other random initial values and AXI ready patterns."""
    sc = one_carrier_qpsk()
    sc.name = 'random_init'
    sc.stimulus = 'one_carrier_qpsk'
    return sc


def adc_gaps():
    """one_carrier_qpsk with the ADC model holding adc_valid low for 1 to 8 clocks before 5% of the lines."""
    sc = one_carrier_qpsk()
    sc.name = 'adc_gaps'
    sc.stimulus = 'one_carrier_qpsk'
    sc.adc_gaps = (5, 8, 'adc_gaps/pattern')
    return sc


def adc_gaps_mixed_rates():
    """mixed_rates with the ADC model holding adc_valid low for 1 to 4 clocks before 2% of the lines."""
    sc = mixed_rates()
    sc.name = 'adc_gaps_mixed_rates'
    sc.stimulus = 'mixed_rates'
    sc.adc_gaps = (2, 4, 'adc_gaps_mixed_rates/pattern')
    return sc


def _check_timestamp_wrap(sc, outcomes, back):
    times = sorted({rec.sftime for recs in back.records.values() for rec in recs})
    print('timestamp_wrap model: superframe times %s' % ', '.join('%012x' % t for t in times))
    if not any(t >= 1 << 47 for t in times) or not any(t < 1 << 32 for t in times):
        raise ValueError('timestamp_wrap: the records do not straddle the wrap of the time base')


def timestamp_wrap():
    """one_carrier_qpsk with the time base loaded 100,000 samples before it wraps at 2^48, so the first
    superframe starts with every high timestamp bit set and the second after the wrap."""
    sc = one_carrier_qpsk()
    sc.name = 'timestamp_wrap'
    sc.stimulus = 'one_carrier_qpsk'
    sc.first_timestamp = TIME_MODULO - 100000
    sc.check = _check_timestamp_wrap
    return sc


def one_carrier_errors():
    rng = gen.rng_for('one_carrier_errors/impairments')
    car = _qpsk_carrier()
    vno = Vno(1, ring_base=0x10000000, ring_stride=3)
    modcods = {3: (1 << 16) | (1 << 2) | 0, 5: (1 << 16) | (1 << 2) | 3}
    first = [gen.Slot(0, 1, 16, 940, 0x28), gen.Slot(0, 1, 960, 200, 0x28), gen.Slot(0, 1, 1170, 200, 0x28)]
    second = [gen.Slot(0, 1, 16, 200, 0x28), gen.Slot(0, 1, 230, 940, 0x28)]
    phase = Phase(superframe_symbols=1400, plans=[first, second], swap_each=True, sends=[
        [Transmit(impairment=_impairment(rng)), Transmit(present=False),
         Transmit(header_flips=6, truncate=True, impairment=_impairment(rng))],
        [Transmit(modcod_index=5, truncate=True, impairment=_impairment(rng)), Transmit(impairment=_impairment(rng))],
    ])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    return Scenario('one_carrier_errors', [car], [vno], modcods, [1], [phase], noise_sigma=sigma)


def reset_mid_traffic():
    rng = gen.rng_for('reset_mid_traffic/impairments')
    car = _qpsk_carrier()
    vno = Vno(1, ring_base=0x10000000, ring_stride=3)
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    plan = [gen.Slot(0, 1, 16, 940, 0x08), gen.Slot(0, 1, 944, 940, 0x08)]
    before = Phase(superframe_symbols=1880, plans=[plan],
                   sends=[[Transmit(impairment=_impairment(rng)) for _ in plan]])
    after = Phase(superframe_symbols=1880, plans=[plan],
                  sends=[[Transmit(impairment=_impairment(rng)) for _ in plan]])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    # the reset lands 16 symbols into the second burst's preamble, with the first burst's record written
    # and its responses held back
    return Scenario('reset_mid_traffic', [car], [vno], modcods, [1], [before, after], noise_sigma=sigma,
                    reset_after=960, stalls=[(0, 930, 1, 6000)])


READY_CLOCK = 3             # first clock after a reset in which pready may be high, clock 1 the first with rst_n high


def _reset_first_clock(name, at):
    """Three superframes of reset_mid_traffic's plan, the first two cut by a reset 960 symbols after their
    strobe. The first burst's codeword is then still held in the block, the VNO's write responses are stalled
    and the second burst's preamble is on air. The access phase of a write of VNO 1's RING_BASE after the first reset,
    and of a read of DET_ETA (reset value 0) after the second, is clock `at` after the reset."""
    rng = gen.rng_for(name + '/impairments')
    car = _qpsk_carrier()
    vno = Vno(1, ring_base=0x10000000, ring_stride=3)
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    plan = [gen.Slot(0, 1, 16, 940, 0x08), gen.Slot(0, 1, 944, 940, 0x08)]
    phases = [Phase(superframe_symbols=1880, plans=[plan],
                    sends=[[Transmit(impairment=_impairment(rng)) for _ in plan]]) for _ in range(3)]
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    # DRAINED clear shortly before each reset, so the VNO holds pages when it comes
    held = ['R %05x %08x %08x' % (vno_reg(1, VNO_STATUS), 0, 1 << 9)]
    return Scenario(name, [car], [vno], modcods, [1], phases, noise_sigma=sigma, reset_after=960,
                    stalls=[(0, 930, 1, 6000), (1, 930, 1, 6000)], late_ops=[(0, 955, held), (1, 955, held)],
                    reset_accesses=[('write', at, vno_reg(1, RING_BASE), vno.ring_base), ('read', at, REG_DET_ETA, 0)])


def reset_first_access():
    """The access phases after the resets start in the first clock in which pready may rise."""
    return _reset_first_clock('reset_first_access', READY_CLOCK)


def reset_first_setup():
    """The setup phases after the resets are in the first clock in which pready may rise."""
    return _reset_first_clock('reset_first_setup', READY_CLOCK + 1)


def mixed_rates():
    rng = gen.rng_for('mixed_rates/impairments')
    level = 3500.0
    carriers = [
        gen.Carrier(index=0, rate=16e6, centre=-20e6, rolloff=1, uwsel=0, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=1, rate=0.25e6, centre=25e6, rolloff=0, uwsel=2, l0=32, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=2, rate=3e6, centre=5e6, rolloff=2, uwsel=3, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=3, rate=1e6, centre=-5.5e6, rolloff=1, uwsel=1, l0=64, win=16, loop=0xA5, amplitude=level),
    ]
    vnos = [Vno(0, ring_base=0x10000000, ring_stride=4, plan_base=0, plan_cap=8),
            Vno(2, ring_base=0x10100000, ring_stride=4, plan_base=16, plan_cap=8),
            Vno(5, ring_base=0x10200000, ring_stride=4, plan_base=32, plan_cap=4)]
    modcods = {0: (1 << 16) | (1 << 2) | 0,
               1: (1 << 16) | (2 << 2) | 1,
               2: (1 << 16) | (91 << 6) | (3 << 2) | 2}
    slots, sends = [], []
    for k in range(6):
        slots.append(gen.Slot(0, 0, 40 + 960 * k, 940, 0x01))
        sends.append(Transmit(modcod_index=0, impairment=_impairment(rng)))
    # the slow carrier's first slot leaves its whole search span after the carrier's first sample
    slots.append(gen.Slot(1, 2, 24, 480, 0x06))
    sends.append(Transmit(modcod_index=2, impairment=_impairment(rng)))
    for k in range(3):
        slots.append(gen.Slot(2, 2, 30 + 700 * k, 660, 0x06))
        sends.append(Transmit(modcod_index=1, impairment=_impairment(rng)))
    for k in range(2):
        slots.append(gen.Slot(3, 5, 20 + 940 * k, 940, 0x01))
        sends.append(Transmit(modcod_index=0, impairment=_impairment(rng)))
    phase = Phase(superframe_symbols=510, plans=[slots], sends=[sends])
    sigma = channel.sigma_for(20.0, level, 16e6)
    return Scenario('mixed_rates', carriers, vnos, modcods, [1, 2, 3], [phase], noise_sigma=sigma)


def offset_edge():
    """Carrier offsets at +0.95 and -0.95 of the estimator range 1 / (T (N + 1)), N = L0 / 2."""
    car = _qpsk_carrier()
    vno = Vno(1, ring_base=0x10000000, ring_stride=3)
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    edge = 0.95 * car.rate / (car.l0 // 2 + 1)
    plan = [gen.Slot(0, 1, 16, 940, 0x08), gen.Slot(0, 1, 944, 940, 0x08)]
    sends = [Transmit(impairment=channel.Impairment(esno_db=20.0, freq_hz=sign * edge, phase=1.0, timing=0.1))
             for sign in (1, -1)]
    phase = Phase(superframe_symbols=1880, plans=[plan], sends=[sends])
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)
    return Scenario('offset_edge', [car], [vno], modcods, [1], [phase], noise_sigma=sigma)


def plan_swap_straddle():
    """VNO 2 swaps its plan at the boundary that VNO 1's burst on the other carrier straddles."""
    rng = gen.rng_for('plan_swap_straddle/impairments')
    first = _qpsk_carrier()
    second = gen.Carrier(index=1, rate=1e6, centre=-4.1e6, rolloff=1, uwsel=2, l0=64, win=16, loop=0xA5,
                         amplitude=first.amplitude)
    vnos = [Vno(1, ring_base=0x10000000, ring_stride=3, plan_base=0, plan_cap=4),
            Vno(2, ring_base=0x10100000, ring_stride=3, plan_base=8, plan_cap=4)]
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    straddle = gen.Slot(0, 1, 1400, 940, 0x08)
    plans = [[straddle, gen.Slot(1, 2, 16, 940, 0x08)],
             [straddle, gen.Slot(1, 2, 500, 940, 0x08)]]
    sends = [[Transmit(impairment=_impairment(rng)) for _ in plan] for plan in plans]
    phase = Phase(superframe_symbols=1880, plans=plans, sends=sends, swap_each=True, swap_vnos=[2])
    sigma = channel.sigma_for(20.0, first.amplitude, first.rate)
    return Scenario('plan_swap_straddle', [first, second], vnos, modcods, [1], [phase], noise_sigma=sigma)


def ring_full_adjacent():
    """Adjacent carriers with the same slots, so their bursts end together, while VNO 1's ring of two
    entries is full. Software frees it after the last burst and the held codewords follow."""
    rng = gen.rng_for('ring_full_adjacent/impairments')
    first = _qpsk_carrier()
    second = gen.Carrier(index=1, rate=1e6, centre=first.centre + 1.75e6, rolloff=1, uwsel=2, l0=64, win=16,
                         loop=0xA5, amplitude=first.amplitude)
    vnos = [Vno(1, ring_base=0x10000000, ring_log2=1, ring_stride=3, plan_base=0, plan_cap=4),
            Vno(2, ring_base=0x10100000, ring_stride=3, plan_base=8, plan_cap=4)]
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    plan = [gen.Slot(0, 1, 16, 940, 0x08), gen.Slot(1, 2, 16, 940, 0x08),
            gen.Slot(0, 1, 944, 940, 0x08), gen.Slot(1, 2, 944, 940, 0x08)]
    sends = [[Transmit(impairment=_impairment(rng)) for _ in plan] for _ in range(2)]
    phase = Phase(superframe_symbols=1880, plans=[plan, plan], sends=sends)
    sigma = channel.sigma_for(20.0, first.amplitude, first.rate)
    return Scenario('ring_full_adjacent', [first, second], vnos, modcods, [1], [phase], noise_sigma=sigma,
                    late_writes=[(0, 3900, vno_reg(1, RING_CONS), 2)])


def bus_error():
    """SLVERR on the first record of the VNO halts its ring, and software restarts it before the second."""
    sc = one_carrier_qpsk()
    sc.name = 'bus_error'
    sc.stimulus = 'one_carrier_qpsk'
    sc.stalls = []
    sc.bus_errors = [(0, 0, 1, 1)]
    sc.lost_records = {1: 1}
    sc.late_writes = [(0, 1400, vno_reg(1, VNO_CTRL), 3)]
    return sc


SCENARIOS = {
    'bus_error': bus_error,
    'ring_full_adjacent': ring_full_adjacent,
    'offset_edge': offset_edge,
    'plan_swap_straddle': plan_swap_straddle,
    'random_init': random_init,
    'adc_gaps': adc_gaps,
    'adc_gaps_mixed_rates': adc_gaps_mixed_rates,
    'timestamp_wrap': timestamp_wrap,
    'mixed_rates': mixed_rates,
    'reset_mid_traffic': reset_mid_traffic,
    'reset_first_access': reset_first_access,
    'reset_first_setup': reset_first_setup,
    'one_carrier_qpsk': one_carrier_qpsk,
    'one_carrier_errors': one_carrier_errors,
}

from . import scen_load  # noqa: E402
SCENARIOS.update(scen_load.SCENARIOS)
from . import scen_control  # noqa: E402, after the table it extends
SCENARIOS.update(scen_control.SCENARIOS)
from . import scen_targets  # noqa: E402
SCENARIOS.update(scen_targets.SCENARIOS)
from . import scen_channel  # noqa: E402
SCENARIOS.update(scen_channel.SCENARIOS)
from . import random_traffic  # noqa: E402
SCENARIOS.update(random_traffic.SCENARIOS)
from . import scen_irq  # noqa: E402
SCENARIOS.update(scen_irq.SCENARIOS)
from . import scen_queue  # noqa: E402
SCENARIOS.update(scen_queue.SCENARIOS)
from . import scen_overrun  # noqa: E402
SCENARIOS.update(scen_overrun.SCENARIOS)
from . import scen_meet  # noqa: E402
SCENARIOS.update(scen_meet.SCENARIOS)
from . import scen_writeback  # noqa: E402
SCENARIOS.update(scen_writeback.SCENARIOS)
from . import scen_reset  # noqa: E402
SCENARIOS.update(scen_reset.SCENARIOS)
from . import scen_rewrite  # noqa: E402
SCENARIOS.update(scen_rewrite.SCENARIOS)
from . import scen_disable  # noqa: E402
SCENARIOS.update(scen_disable.SCENARIOS)


def write_stages(out, back):
    """Each stage's outputs in the bus monitor's text form, without the clock field."""
    os.makedirs(out, exist_ok=True)
    for name in BUS_FIELDS:
        with open(os.path.join(out, name + '.txt'), 'w') as handle:
            if name == 'evt':
                # the model keeps counts, so this file holds 'vno code count' lines
                for (vno, k), value in sorted(back.stats.items()):
                    if k <= records.EVT_CRC_FAIL:
                        handle.write('%x %x %x\n' % (vno, k, value))
                continue
            for entry in back.stages[name]:
                if name == 'rec':
                    desc, rec = entry
                    entry = (desc, rec.vno, rec.carrier, rec.sfn, rec.slot, rec.modcod, rec.mod, rec.code, rec.long,
                             rec.sftime, rec.esno, rec.timing, rec.freq, rec.iterations, rec.synd_ok, rec.crc_ok,
                             rec.payload_bytes, rec.clocks, 0)
                handle.write(bus_line(name, entry) + '\n')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--name', required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('--stages', help='folder for every stage output in the bus monitor form')
    args = parser.parse_args()
    if args.name not in SCENARIOS:
        raise SystemExit('unknown scenario %s (known: %s)' % (args.name, ', '.join(sorted(SCENARIOS))))
    sc = SCENARIOS[args.name]()
    outcomes, back = run(sc, args.out)
    if args.stages:
        write_stages(args.stages, back)
    for window, outcome in outcomes:
        print('vno %d car %d sfn %d slot %d: %s' % (window.vno, window.car, window.sfn, window.slot, outcome))
    for vno, recs in sorted(back.records.items()):
        for rec in recs:
            print('record vno %d seq %d: iterations %d crc %d esno %.2f dB freq %d timing %d' % (
                vno, rec.seq, rec.iterations, rec.crc_ok, rec.esno / 256.0, rec.freq, rec.timing))


if __name__ == '__main__':
    main()
