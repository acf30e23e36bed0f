from dataclasses import dataclass

from . import btp, channel, codes, det, gen

SUPERFRAMES = 20            # superframes of the phase after the reset
FIRST_SUPERFRAMES = 3       # superframes of the phase that the reset cuts short
RESET_AT = 2.5              # superframes from the first strobe to the reset
PERIODIC_ROOM = 700         # symbols per superframe from which a carrier repeats one layout
FIXED_VNOS = (0, 1, 2, 3, 4)
SWAPPING_VNOS = (5, 6, 7)
GUARD_SYMBOLS = 12
ISSUE_MARGIN = 3000         # clocks between the last window issue of a superframe and the next strobe
DISABLE_MARGIN = 400        # clocks between a VNO enable write and any window issue of that VNO
STROBE_MARGIN = 2500        # clocks between a VNO enable write and a strobe
MODCOD_MARGIN = 9000        # clocks between a MODCOD write and a header that uses the entry
CONSUME_MARK = 1 << 31      # RING_CONS data that the script turns into a read of RING_PROD written back
CROWD_LEAD = (40, 300)      # clocks by which a crowding header ends ahead of the crowded one
CROWD_WAIT = 2.5            # superframes a slow carrier may stay idle to join a crowd
ENABLE_AFTER = (0.3, 0.8)   # superframes from a carrier disable to its enable
MIN_EVENTS = 3              # carrier disables and overruns after admission that a run must show
REFERENCE_LEVEL = 3500.0    # amplitude of the fastest carrier at 20 dB
LOWEST_LEVEL = 1200.0

QPSK, PSK8, APSK16 = 0, 1, 2
LONG = 1 << 14
VALID = 1 << 16


def modcod_word(mod, code, gamma=0):
    return VALID | (gamma << 6) | (code << 2) | mod | (LONG if code >= 5 else 0)


# MODCOD table at start, every modulation with short and long codes and three ring ratios; entry 7 is reserved
START_MODCODS = {
    0: modcod_word(QPSK, 1),
    1: modcod_word(QPSK, 5),
    2: modcod_word(PSK8, 2),
    3: modcod_word(PSK8, 7),
    4: modcod_word(APSK16, 3, 91),
    5: modcod_word(APSK16, 8, 84),
    6: modcod_word(APSK16, 0, 100),
    7: 0,
}
LONG_ENTRIES = 0x2A             # entries 1, 3 and 5

# rewrites during the run bring in the other default codes and a fourth ring ratio, at equal or shorter lengths
REWRITES = [
    (0, modcod_word(QPSK, 4)),
    (1, modcod_word(QPSK, 6)),
    (3, modcod_word(PSK8, 9)),
    (4, modcod_word(APSK16, 3, 76)),
]


@dataclass
class Traffic:
    """Figures that set one random scenario apart."""
    name: str
    rates: list                 # Msym/s per carrier, the fast ones first
    l0s: list
    esnos: list                 # dB per carrier
    superframe_symbols: int     # of the slowest carrier
    quota_vno: int              # small quota, and a ring of four left full for a while
    stall_vno: int              # responses held for two superframes
    error_vno: int              # SLVERR, then restarted
    toggle_vno: int             # disabled and enabled again
    small_region: int           # carrier with a region below the rule
    region_margin: int          # its words above the floor of one window span
    disabled: tuple = ()        # slow carriers disabled with a burst in flight, in this order
    disable_from: int = 9       # superframe of the second phase from which the first disable is placed
    disable_step: int = 3       # superframes between the disables
    crowds: tuple = (3, 5, 7, 9, 11, 13, 15, 17)   # superframes of the second phase with a crowded header
    aim_leads: tuple = ()       # clocks ahead of the crowded header, per fast carrier built after the small region
    seed: str = None            # name of the random draws, the scenario name unless given
    axi_ready: int = 70
    modcods: dict = None        # MODCOD table at start, START_MODCODS unless given
    slow_entries: tuple = None  # (lowest Msym/s, entries) of slow-carrier slots, by rising rate
    long_first: bool = False    # every fast carrier layout but the small region's opens with a long-code slot
    icaps: tuple = None         # per VNO
    quotas: tuple = None        # per VNO
    quanta: tuple = None        # per VNO
    ring_log2s: tuple = None    # per VNO
    superframes: int = SUPERFRAMES
    first_superframes: int = FIRST_SUPERFRAMES
    reset_at: float = RESET_AT
    first_stall: float = 1.9    # superframes from the first strobe to the stall that the reset meets
    first_errors: tuple = ()    # (VNO, superframe) of error responses before the reset, with no restart
    rewrites: tuple = None      # (entry, word, superframe) of the MODCOD rewrites
    more_stalls: tuple = ()     # (VNO, earliest and latest superframe, superframes held)
    more_errors: tuple = ()     # (VNO, earliest and latest superframe, superframes to the restart)
    more_toggles: tuple = ()    # (VNO, earliest and latest superframe of the disable, superframes disabled)


def burst_length(word, l0):
    mod, code = word & 3, (word >> 2) & 0xF
    return gen.burst_symbols(l0, 6144 if code >= 5 else 1536, (2, 3, 4)[mod])


def make_carriers(traffic):
    """Carriers packed across the slice from -31 MHz with guard bands, at their own Es/N0."""
    sigma = channel.sigma_for(20.0, REFERENCE_LEVEL, max(traffic.rates) * 1e6)
    carriers = []
    low = -31e6
    for c, rate in enumerate(traffic.rates):
        width = 1.4 * rate * 1e6 + 0.6e6
        level = max(channel.amplitude_for(traffic.esnos[c], sigma, rate * 1e6), LOWEST_LEVEL)
        carriers.append(gen.Carrier(index=c, rate=rate * 1e6, centre=low + width / 2, rolloff=c % 3, uwsel=c & 3,
                                    l0=traffic.l0s[c], win=16, loop=0xA5, amplitude=float(level)))
        low += width
    return carriers, sigma


class Builder:
    def __init__(self, traffic):
        from . import scenario
        self.top = scenario
        self.traffic = traffic
        self.rng = gen.rng_for((traffic.seed or traffic.name) + '/plan')
        self.carriers, self.sigma = make_carriers(traffic)
        self.symbol_clocks = max(c.clocks_per_symbol for c in self.carriers)
        self.period = traffic.superframe_symbols * self.symbol_clocks
        self.modcods = START_MODCODS
        self.long_entries = LONG_ENTRIES
        if traffic.modcods is not None:
            self.modcods = dict(traffic.modcods)
            self.long_entries = sum(1 << e for e, word in self.modcods.items() if word & LONG)

    def due(self, car, start):
        return btp.due_time(start, car.cps(), self.top.pipeline_delay(car) & 0xFFFFFF)

    def fits(self, entries, car, room):
        return [e for e in entries if self.modcods[e] and burst_length(self.modcods[e], car.l0) + 4 <= room]

    def periodic(self, car):
        return self.period / car.clocks_per_symbol >= PERIODIC_ROOM

    def aim_start(self, car, heard, lead):
        """Start of a slot of `car` whose header ends at least `lead` clocks before `heard`, if one fits."""
        delay = self.top.pipeline_delay(car) + self.top.search_halfwidth(car) * car.clocks_per_symbol
        start = int((heard - lead - delay) // car.clocks_per_symbol) - car.l0 - 32
        room = int(self.period / car.clocks_per_symbol) - start - GUARD_SYMBOLS
        if start < 8 or self.due(car, start) >= self.period - ISSUE_MARGIN or not self.fits(range(7), car, room):
            return None
        return start

    def plans(self, superframes, crowds=()):
        """Slots of every superframe of one phase: fast carriers repeat a layout, slow ones run on.

        In each superframe of `crowds` the slow carriers wait, when they can, for a slot whose header ends
        shortly before one of the small-region carrier, so that header waits behind their estimates.
        With `aim_leads` the fast carriers built after the small-region carrier place one slot each so that
        their headers end that many clocks before the same header, in every superframe.
        """
        rng = self.rng
        plans = [[] for _ in range(superframes)]
        layouts = {}
        periodic = [c for c in self.carriers if self.periodic(c)]
        aimed = None
        leads = []
        owner = int(rng.integers(0, len(FIXED_VNOS)))
        for rank, car in enumerate(periodic):
            room_total = int(self.period / car.clocks_per_symbol)
            aim = self.aim_start(car, self.header_clock(0, aimed), leads.pop(0)) if aimed and leads else None
            start, layout = 8, []
            long_at = 8 if rank == 0 or self.traffic.long_first and car.index != self.traffic.small_region else None
            if rank == 0 and car.index == self.traffic.small_region and self.traffic.aim_leads:
                # the long slot goes last, so the carriers that aim can reach the short slots ahead of it
                longest = max(burst_length(self.modcods[e], car.l0) for e in
                              self.fits([e for e in range(7) if 1 << e & self.long_entries], car, room_total)) + 4
                if self.due(car, room_total - GUARD_SYMBOLS - longest) < self.period - ISSUE_MARGIN:
                    long_at = aim = room_total - GUARD_SYMBOLS - longest
            while self.due(car, start) < self.period - ISSUE_MARGIN:
                # slots ahead of the aimed one end a guard before it
                room = (aim if aim is not None else room_total) - start - GUARD_SYMBOLS
                # the fastest carrier has one slot for every long code, and no layout has two
                long_taken = start < (long_at or 0) or any(slot.mcmask & self.long_entries for slot in layout)
                candidates = self.fits([e for e in range(7) if not (long_taken and 1 << e & self.long_entries)],
                                       car, room)
                if not candidates and aim is not None:
                    start, aim = aim, None
                    continue
                if not candidates:
                    break
                count = min(len(candidates), int(rng.integers(1, 4)))
                entries = sorted(int(e) for e in rng.choice(candidates, size=count, replace=False))
                if start == long_at:
                    entries = self.fits([e for e in range(7) if 1 << e & self.long_entries], car, room) or entries
                length = max(burst_length(self.modcods[e], car.l0) for e in entries) + 4
                layout.append(gen.Slot(car.index, FIXED_VNOS[owner % len(FIXED_VNOS)], start, length,
                                       sum(1 << e for e in entries) | 0x80))
                owner += 1
                start += length + GUARD_SYMBOLS
            for number in range(superframes):
                plans[number] += layout
            layouts[car.index] = layout
            if car.index == self.traffic.small_region and self.traffic.aim_leads:
                aimed = self.aim_target(layout, periodic[rank + 1:])
                leads = list(self.traffic.aim_leads)

        # headers to crowd, on the slot of the small-region carrier that the fixed layouts already crowd most
        small = [slot for slot in layouts.get(self.traffic.small_region, []) if slot.vno != self.traffic.quota_vno]

        def crowding(slot):
            heard = self.header_clock(0, slot)
            load = 0
            for other in [s for layout in layouts.values() for s in layout]:
                lead = heard - self.header_clock(0, other)
                if 0 < lead < 600:
                    load += self.carriers[other.carrier].l0 + self.top.estimate_clocks(self.carriers[other.carrier].l0)
            return load
        targets = []
        if aimed:
            small = [aimed]
        if small:
            chosen = max(small, key=crowding)
            targets = [self.header_clock(number, chosen) for number in crowds if number < superframes]
        owner = int(rng.integers(0, len(SWAPPING_VNOS)))
        for car in [c for c in self.carriers if not self.periodic(c)]:
            usable = [4, 6] if car.rate < 1e6 else [0, 2, 4, 6]
            if self.traffic.slow_entries:
                usable = [list(entries) for rate, entries in self.traffic.slow_entries if car.rate >= rate * 1e6][-1]
            clock = 8 * car.clocks_per_symbol
            lead = self.top.pipeline_delay(car) + (self.top.search_halfwidth(car) + car.l0 + 32) * car.clocks_per_symbol
            while True:
                for target in targets:
                    begin = target - float(rng.uniform(*CROWD_LEAD)) - lead
                    # a crowd that this carrier could join only with a window issued too late is left out
                    late = self.due(car, int(round(begin % self.period / car.clocks_per_symbol))) > \
                        self.period - ISSUE_MARGIN
                    if clock <= begin <= clock + CROWD_WAIT * self.period and not late:
                        clock = begin
                        break
                number = int(clock // self.period)
                start = int(round((clock - number * self.period) / car.clocks_per_symbol))
                if self.due(car, start) > self.period - ISSUE_MARGIN:
                    clock = (number + 1) * self.period + 8 * car.clocks_per_symbol
                    continue
                count = int(rng.integers(1, 3))
                entries = sorted(int(e) for e in rng.choice(usable, size=count, replace=False))
                length = max(burst_length(self.modcods[e], car.l0) for e in entries) + 4
                end = number * self.period + (start + length) * car.clocks_per_symbol
                if end > superframes * self.period:
                    break
                plans[number].append(gen.Slot(car.index, SWAPPING_VNOS[owner % len(SWAPPING_VNOS)], start, length,
                                              sum(1 << e for e in entries) | 0x80))
                owner += 1
                clock = end + (GUARD_SYMBOLS + int(rng.integers(0, 60))) * car.clocks_per_symbol
        by_index = {c.index: c for c in self.carriers}
        for plan in plans:
            plan.sort(key=lambda s: (s.vno, self.due(by_index[s.carrier], s.start), s.carrier))
        return plans

    def aim_target(self, layout, later):
        """The small-region slot that most of the later fast carriers can aim at, the latest on a tie.

        A long-code slot is never the target, because it may be the only one in the scenario.
        """
        slots = [slot for slot in layout if slot.vno != self.traffic.quota_vno and not slot.mcmask & self.long_entries]
        if not slots:
            return None

        def reach(slot):
            heard = self.header_clock(0, slot)
            return sum(1 for car, lead in zip(later, self.traffic.aim_leads)
                       if self.aim_start(car, heard, lead) is not None), slot.start
        return max(slots, key=reach)

    def transmit(self, slot):
        """One burst for a slot: mostly good, sometimes absent, off in its header, or for another VNO."""
        rng = self.rng
        car = self.carriers[slot.carrier]
        entries = self.fits([e for e in range(7) if slot.mcmask >> e & 1], car, slot.length)
        send = self.top.Transmit(modcod_index=int(rng.choice(entries)))
        roll = rng.random()
        if roll < 0.06:
            send.present = False
        elif roll < 0.11:
            send.header_flips = int(rng.integers(5, 8))
            send.truncate = True
        elif roll < 0.15:
            send.modcod_word = self.modcods[send.modcod_index]
            send.modcod_index = 7
            send.truncate = True
        elif roll < 0.18:
            send.vno_tag = (slot.vno + 1) % 8
            send.truncate = True
        span = car.rate / (car.l0 // 2 + 1)
        send.impairment = channel.Impairment(freq_hz=float(rng.uniform(-0.6, 0.6)) * span,
                                             phase=float(rng.uniform(0.0, 6.28)),
                                             timing=float(rng.uniform(-0.3, 0.3)))
        return send

    def header_clock(self, number, slot):
        """Clock from the first strobe at which det has the header, near enough for the margins."""
        car = self.carriers[slot.carrier]
        delay = self.top.pipeline_delay(car) + self.top.search_halfwidth(car) * car.clocks_per_symbol
        return number * self.period + (slot.start + car.l0 + 32) * car.clocks_per_symbol + delay

    def issue_clocks(self, plans, vno):
        """Clocks from the first strobe at which btp issues the VNO's windows."""
        clocks = []
        for number, plan in enumerate(plans):
            for slot in plan:
                if slot.vno == vno:
                    clocks.append(number * self.period + max(self.due(self.carriers[slot.carrier], slot.start), 1))
        return clocks

    def quiet_clock(self, plans, vno, low, high):
        """A clock in [low, high) away from the strobes and from the VNO's window issues."""
        issues = self.issue_clocks(plans, vno)
        for _ in range(400):
            clock = float(self.rng.uniform(low, high))
            offset = clock % self.period
            if offset < STROBE_MARGIN or offset > self.period - STROBE_MARGIN:
                continue
            if all(abs(clock - issue) > DISABLE_MARGIN for issue in issues):
                return clock
        raise ValueError('no clock between %d and %d clear of the windows of VNO %d' % (low, high, vno))

    def symbols(self, clock):
        return clock / self.symbol_clocks

    def disables(self, plans):
        """Slots of the slow carriers whose bursts meet a carrier disable, one per carrier.

        The carrier carries no slot after the burst, because the epoch after the enable starts at a clock that
        the APB timing of the testbench decides and the model does not know.
        """
        hit = []
        for rank, c in enumerate(self.traffic.disabled):
            first = self.traffic.disable_from + self.traffic.disable_step * rank
            slots = [(number, slot) for number in range(self.traffic.disable_from - 4, len(plans))
                     for slot in plans[number] if slot.carrier == c]
            chosen = next((item for item in slots if item[0] >= first), slots[-1] if slots else None)
            if chosen is None:
                raise ValueError('carrier %d has no slot from superframe %d for a disable' % (c, first))
            number, slot = chosen
            hit.append((number, slot))
            for later in range(number, len(plans)):
                plans[later] = [other for other in plans[later]
                                if other.carrier != c or (later == number and other.start <= slot.start)]
        return hit

    def disable_writes(self, hit, sends_of):
        """Disable and enable writes for the bursts of `hit`.

        Every disable but the last falls in the payload, so the burst ends with END ABORT. The last falls
        before the header ends, so det drops the window or the detected burst before its PRE run.
        """
        top, rng = self.top, self.rng
        writes = []
        for rank, (number, slot) in enumerate(hit):
            car = self.carriers[slot.carrier]
            header = self.header_clock(number, slot)
            if rank == len(hit) - 1:
                off = header - float(rng.uniform(0.2, 0.6)) * (car.l0 + 4) * car.clocks_per_symbol
            else:
                word = self.modcods[sends_of(number, slot).modcod_index]
                payload = (burst_length(word, car.l0) - car.l0 - 32) * car.clocks_per_symbol
                off = header + 12000 + float(rng.uniform(0.1, 0.6)) * (payload - 24000)
            on = off + float(rng.uniform(*ENABLE_AFTER)) * self.period
            writes += [(off, top.car_reg(car.index, top.CAR_CTRL), top.car_ctrl(car, 0)),
                       (on, top.car_reg(car.index, top.CAR_CTRL), top.car_ctrl(car, 1))]
        return writes

    def events(self, plans, sends, disables):
        """Late accesses, held responses and bus errors of the second phase, close together by design."""
        top, traffic, period, rng = self.top, self.traffic, self.period, self.rng
        writes, stalls, errors = [], [], []
        for clock, addr, data in disables:
            writes.append((1, self.symbols(clock), addr, data))

        def write(clock, addr, data):
            writes.append((1, self.symbols(clock), addr, data))

        # software drains every ring once a superframe, except the quota VNO for a while
        full_from = int(rng.integers(2, 5))
        for number in range(traffic.superframes):
            for v in range(8):
                if v == traffic.quota_vno and full_from <= number < full_from + 9:
                    continue
                write(number * period + float(rng.uniform(0.3, 0.9)) * period, top.vno_reg(v, top.RING_CONS),
                      CONSUME_MARK)

        # held responses, an error with a restart, a disable and enable, an AXI stop
        stalls.append((1, self.symbols(float(rng.uniform(2.5, 4.5)) * period), traffic.stall_vno, int(2 * period)))
        error = float(rng.uniform(5.0, 7.0)) * period
        errors.append((1, self.symbols(error), traffic.error_vno, 1))
        write(error + float(rng.uniform(1.5, 2.5)) * period, top.vno_reg(traffic.error_vno, top.VNO_CTRL), 3)
        off = self.quiet_clock(plans, traffic.toggle_vno, 10 * period, 12 * period)
        on = self.quiet_clock(plans, traffic.toggle_vno, off + period, off + 2.5 * period)
        write(off, top.vno_reg(traffic.toggle_vno, top.VNO_CTRL), 0)
        write(on, top.vno_reg(traffic.toggle_vno, top.VNO_CTRL), 1)
        stop = float(rng.uniform(12.0, 15.0)) * period
        write(stop, 0x004, 1)
        write(stop + float(rng.uniform(6000, 12000)), 0x004, 0)

        # code table words written again with their own contents while codewords may hold them
        code_table = codes.load()
        for number, index in ((7, 1), (9, 3), (12, 8), (17, 6)):
            code = code_table[index]
            clock = (number + float(rng.uniform(0.2, 0.8))) * period
            write(clock, top.region(5, 0x1000 + 4 * index + 2), code.edges)
            write(clock + 40 * self.symbol_clocks, top.region(5, code.base + 1), code.matrix_words()[1])

        # MODCOD rewrites, with no header of the entry near the write
        rewrites = traffic.rewrites or [(entry, word, number)
                                        for (entry, word), number in zip(REWRITES, (5, 9, 13, 16))]
        for entry, word, number in rewrites:
            clock = (number + float(rng.uniform(0.2, 0.8))) * period
            write(clock, top.region(4, entry), word)
            if any(burst_length(word, c.l0) > burst_length(self.modcods[entry], c.l0) for c in self.carriers):
                raise ValueError('MODCOD %d rewritten to a burst longer than its slots hold' % entry)
            for n, plan in enumerate(plans):
                for slot, send in zip(plan, sends[n]):
                    if send.modcod_index != entry:
                        continue
                    heard = self.header_clock(n, slot)
                    if send.modcod_index == entry and abs(heard - clock) < MODCOD_MARGIN:
                        others = [e for e in self.fits([e for e in range(7) if slot.mcmask >> e & 1],
                                                       self.carriers[slot.carrier], slot.length)
                                  if e not in [r[0] for r in rewrites]]
                        if others:
                            send.modcod_index = others[0]
                        else:
                            send.present = False
                    elif send.modcod_index == entry and heard > clock:
                        send.modcod_word = word

        # more held responses, errors with their restarts, and VNO disables
        for vno, low, high, held in traffic.more_stalls:
            stalls.append((1, self.symbols(float(rng.uniform(low, high)) * period), vno, int(held * period)))
        for vno, low, high, after in traffic.more_errors:
            clock = float(rng.uniform(low, high)) * period
            errors.append((1, self.symbols(clock), vno, 1))
            write(clock + after * period, top.vno_reg(vno, top.VNO_CTRL), 3)
        for vno, low, high, held in traffic.more_toggles:
            off = self.quiet_clock(plans, vno, low * period, high * period)
            on = self.quiet_clock(plans, vno, off + held * period, off + (held + 1) * period)
            write(off, top.vno_reg(vno, top.VNO_CTRL), 0)
            write(on, top.vno_reg(vno, top.VNO_CTRL), 1)
        return writes, stalls, errors

    def scenario(self):
        top, traffic = self.top, self.traffic
        vnos = []
        for v in range(8):
            small = v == traffic.quota_vno
            vnos.append(top.Vno(v, quota=1 if small else 24, quantum=16384, icap=12 if v % 2 else 20,
                                ring_base=0x10000000 + 0x100000 * v, ring_log2=2 if small else 5, ring_stride=11,
                                plan_base=128 * v, plan_cap=48))
            for name, values in (('quota', traffic.quotas), ('quantum', traffic.quanta), ('icap', traffic.icaps),
                                 ('ring_log2', traffic.ring_log2s)):
                if values:
                    setattr(vnos[-1], name, values[v])
        phases = []
        second_sends = None
        hit = []
        for superframes, crowds in ((traffic.first_superframes, ()), (traffic.superframes, traffic.crowds)):
            plans = self.plans(superframes, crowds)
            if crowds:
                hit = self.disables(plans)
            sends = [[self.transmit(slot) for slot in plan] for plan in plans]
            phases.append(top.Phase(superframe_symbols=traffic.superframe_symbols, plans=plans, sends=sends,
                                    swap_each=True, swap_vnos=list(SWAPPING_VNOS)))
            second_sends = sends

        # the bursts that meet a disable go on air whole and clean
        for number, slot in hit:
            index = phases[1].plans[number].index(slot)
            old = second_sends[number][index]
            entries = self.fits([e for e in range(7) if slot.mcmask >> e & 1], self.carriers[slot.carrier], slot.length)
            modcod = old.modcod_index if old.modcod_index in entries else entries[0]
            second_sends[number][index] = top.Transmit(modcod_index=modcod, impairment=old.impairment)
        disables = self.disable_writes(hit, lambda n, slot: second_sends[n][phases[1].plans[n].index(slot)])
        writes, stalls, errors = self.events(phases[1].plans, second_sends, disables)

        # nothing goes on air in the first phase after the reset
        reset = traffic.reset_at * self.period
        for number, plan in enumerate(phases[0].plans):
            for slot, send in zip(plan, phases[0].sends[number]):
                if number * self.period + slot.start * self.carriers[slot.carrier].clocks_per_symbol > reset - 1000:
                    send.present = False

        # responses held before the reset, so a record is in flight when it comes
        stalls.append((0, self.symbols(traffic.first_stall * self.period), traffic.stall_vno, int(self.period)))
        errors += [(0, self.symbols(at * self.period), vno, 1) for vno, at in traffic.first_errors]
        # one region just above the floor of a window span, so bursts there overrun when the estimator is busy
        car = self.carriers[traffic.small_region]
        first, last = det.span(0, car.l0, top.search_halfwidth(car))
        floor = (last - first + 4) // 4 + 2
        regions = {car.index: floor + traffic.region_margin}
        return top.Scenario(traffic.name, self.carriers, vnos, dict(self.modcods), list(range(10)), phases,
                            noise_sigma=self.sigma, reset_after=self.symbols(traffic.reset_at * self.period),
                            axi_ready=traffic.axi_ready, stalls=stalls,
                            late_writes=sorted(writes, key=lambda item: item[1]), bus_errors=errors,
                            region_words=regions, checking=True, stimulus=traffic.seed)


NORTH_SEA = dict(rates=[8, 6, 4, 2, 2, 1, 0.5, 0.25], l0s=[64, 32, 96, 64, 48, 96, 32, 64],
                 esnos=[20, 18, 20, 16, 20, 18, 20, 20], superframe_symbols=120, quota_vno=2, stall_vno=3,
                 error_vno=1, toggle_vno=4, small_region=1, region_margin=2, disabled=(7, 6, 5),
                 aim_leads=(200, 150, 100))
MONSOON = dict(rates=[16, 3, 2, 1, 1, 0.5, 0.25, 0.25], l0s=[32, 96, 96, 48, 64, 32, 96, 64],
               esnos=[20, 16, 20, 20, 18, 20, 20, 16], superframe_symbols=100, quota_vno=0, stall_vno=4,
               error_vno=2, toggle_vno=1, small_region=0, region_margin=54, disabled=(6, 4, 3), axi_ready=50,
               aim_leads=(150, 100))
CROWDED = dict(crowds=tuple(range(2, 19)), disable_from=12, disable_step=2)


def random_north_sea():
    """Eight carriers up to 8 Msym/s, with superframes long enough for QPSK N = 6144 on the fastest."""
    return Builder(Traffic('random_north_sea', **NORTH_SEA)).scenario()


def random_monsoon():
    """One 16 Msym/s carrier beside seven slow ones, with a slower AXI port."""
    return Builder(Traffic('random_monsoon', **MONSOON)).scenario()


def random_gale():
    """random_north_sea with a crowded header in every superframe and the disables later."""
    return Builder(Traffic('random_gale', seed='random_north_sea', **NORTH_SEA, **CROWDED)).scenario()


def random_squall():
    """random_monsoon with a crowded header in every superframe and the disables later."""
    return Builder(Traffic('random_squall', seed='random_monsoon', **MONSOON, **CROWDED)).scenario()


SCENARIOS = {
    'random_north_sea': random_north_sea,
    'random_monsoon': random_monsoon,
    'random_gale': random_gale,
    'random_squall': random_squall,
}


# MODCOD table with long 8PSK and 16APSK entries
DOLDRUMS_MODCODS = {
    0: modcod_word(QPSK, 2),
    1: modcod_word(PSK8, 6),
    2: modcod_word(PSK8, 7),
    3: modcod_word(PSK8, 3),
    4: modcod_word(APSK16, 8, 91),
    5: modcod_word(APSK16, 9, 84),
    6: modcod_word(APSK16, 4, 100),
    7: 0,
}
# The small region is on the 16 Msym/s carrier, built first, so its long slot goes last and two carriers aim at
# a short slot ahead of it, as in random_monsoon. Longer superframes give the 6 Msym/s carrier room for a long slot
# beside its aimed one, which the 2 and 4 Msym/s carriers do not have. The slowest carrier keeps short codes, because
# one long burst there would take 11 superframes and leave no slot for its carrier disable.
DOLDRUMS = dict(rates=[16, 6, 4, 2, 2, 1, 0.5, 0.25], l0s=[32, 96, 96, 64, 48, 96, 32, 64],
                esnos=[20, 18, 20, 16, 20, 18, 20, 20], superframe_symbols=150, quota_vno=0, stall_vno=3,
                error_vno=1, toggle_vno=4, small_region=0, region_margin=54, disabled=(7, 6, 5), aim_leads=(150, 100),
                axi_ready=35,
                modcods=DOLDRUMS_MODCODS, slow_entries=((0, (6, 3)), (0.5, (4, 5, 6)), (1, (0, 1, 3, 4, 5, 6))),
                long_first=True, icaps=(1, 0, 20, 20, 0, 1, 20, 12), quotas=(5, 12, 12, 12, 12, 12, 10, 10),
                quanta=(2048, 2048, 16384, 16384, 2048, 2048, 16384, 8192), ring_log2s=(2, 5, 3, 3, 5, 3, 3, 5),
                rewrites=((0, modcod_word(QPSK, 1), 5), (1, modcod_word(PSK8, 9), 9),
                          (2, modcod_word(APSK16, 7, 84), 13), (4, modcod_word(APSK16, 8, 76), 16)),
                more_stalls=((2, 6.0, 7.0, 3.0), (6, 6.5, 7.5, 3.0), (5, 7.0, 8.0, 2.5), (3, 13.0, 14.0, 2.5)),
                more_errors=((2, 15.0, 16.0, 1.5),), more_toggles=((3, 14.0, 15.0, 0.5),))

# control traffic on the fastest and slowest carriers: MODCOD rewrites that change modulation, code and length,
# a halted ring disabled and enabled before its restart, more disables, and a later reset that meets a halted ring
WILLIWAW = dict(MONSOON, toggle_vno=3, first_superframes=5, reset_at=3.6, first_stall=3.0, first_errors=((2, 3.0),),
                icaps=(1, 0, 20, 1, 0, 20, 1, 0), quotas=(4, 12, 12, 12, 12, 11, 11, 11),
                quanta=(2048, 2048, 16384, 2048, 2048, 16384, 2048, 2048),
                rewrites=((5, modcod_word(APSK16, 3, 84), 4), (3, modcod_word(APSK16, 9, 91), 6),
                          (1, modcod_word(PSK8, 6), 8), (2, modcod_word(APSK16, 2, 100), 11),
                          (0, modcod_word(PSK8, 1), 13), (6, modcod_word(APSK16, 4, 76), 15)),
                more_stalls=((5, 8.0, 9.0, 2.0), (7, 8.5, 9.5, 2.0)),
                more_errors=((1, 9.0, 9.5, 3.0),),
                more_toggles=((1, 10.0, 10.5, 0.5), (6, 13.0, 14.0, 0.5), (3, 16.0, 17.0, 0.5)))


def random_doldrums():
    """Long 8PSK and 16APSK codes on most carriers, caps of 0, 1 and 20, a quota of 5 pages, a slow AXI port, and
    responses of four VNOs held long enough to fill their rings and quotas while the others run."""
    return Builder(Traffic('random_doldrums', **DOLDRUMS)).scenario()


def random_williwaw():
    """random_monsoon's 16 and 0.25 Msym/s carriers under MODCOD rewrites, VNO disables, a halted ring disabled
    before its restart, and a reset that meets a halted ring and a long codeword in demapping."""
    return Builder(Traffic('random_williwaw', **WILLIWAW)).scenario()


SCENARIOS.update({
    'random_doldrums': random_doldrums,
    'random_williwaw': random_williwaw,
})
