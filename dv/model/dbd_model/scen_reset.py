from . import channel, gen

REG_ID = 0x000
REG_STATUS = 0x008
ID_VALUE = 0x44424D01
AXI_IDLE = 1 << 0
DRAINED = 1 << 9
FIRST_ACCESS = 3            # access phase in clock 3, setup phase in clock 2, clock 1 the first with rst_n high
RESET_CLOCKS = 20


def _base():
    # imported late, because scenario.py imports this module for its table
    from . import scenario
    return scenario


def reset_values_first_access():
    """Every region 0 register with a nonzero reset value is read in the first access that reset allows.

    STATUS is read after power-on and after a reset that comes while VNO 1 holds pages with its write
    responses held, VNO 1's VNO_STATUS after a second such reset, and ID and the other VNO_STATUS registers
    after eight resets in a row in the third phase. The fourth phase is checked as any other traffic."""
    base = _base()
    rng = gen.rng_for('reset_values_first_access/impairments')
    car = base._qpsk_carrier()
    vno = base.Vno(1, ring_base=0x10000000, ring_stride=3)
    modcods = {3: (1 << 16) | (1 << 2) | 0}
    plan = [gen.Slot(0, 1, 16, 940, 0x08), gen.Slot(0, 1, 944, 940, 0x08)]
    phases = [base.Phase(superframe_symbols=1880, plans=[plan],
                         sends=[[base.Transmit(impairment=base._impairment(rng)) for _ in plan]]) for _ in range(4)]
    sigma = channel.sigma_for(20.0, car.amplitude, car.rate)

    # VNO 1 holds pages shortly before each reset
    held = ['R %05x %08x %08x' % (base.vno_reg(1, base.VNO_STATUS), 0, DRAINED)]
    others = [(REG_ID, ID_VALUE)] + [(base.vno_reg(v, base.VNO_STATUS), DRAINED) for v in range(8) if v != 1]
    resets = ['RSTR %x %x %05x %08x ffffffff' % (RESET_CLOCKS, FIRST_ACCESS, addr, value) for addr, value in others]
    late_ops = [(0, 955, held), (1, 955, held), (2, 945, held), (2, 950, resets)]
    return base.Scenario('reset_values_first_access', [car], [vno], modcods, [1], phases, noise_sigma=sigma,
                         reset_after=960, reset_clocks=RESET_CLOCKS,
                         stalls=[(number, 930, 1, 6000) for number in range(3)], late_ops=late_ops,
                         reset_accesses=[('read', FIRST_ACCESS, REG_STATUS, AXI_IDLE),
                                         ('read', FIRST_ACCESS, base.vno_reg(1, base.VNO_STATUS), DRAINED),
                                         ('read', FIRST_ACCESS, REG_STATUS, AXI_IDLE)],
                         power_on_read=(FIRST_ACCESS, REG_STATUS, AXI_IDLE))


SCENARIOS = {
    'reset_values_first_access': reset_values_first_access,
}
