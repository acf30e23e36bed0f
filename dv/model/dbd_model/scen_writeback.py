import numpy as np

from . import channel, codes, gen

# CODE LOADED AT RUN TIME
# C_K = 13 leaves one column for the last write-back word of six columns.
WRITEBACK_COLS = 24
WRITEBACK_KCOLS = 13
WRITEBACK_LAYERS = 11
INFO_DEGREE = 3


def writeback_code(name):
    """A rate 13/24 code with random shifts and layer offsets, a staircase parity part, a base between 2,000
    and 3,000 and a directory entry from 10 to 15."""
    rng = gen.rng_for(name + '/code')
    layers = [[] for _ in range(WRITEBACK_LAYERS)]

    # every information column in INFO_DEGREE layers, at least two in each layer
    while True:
        picks = [rng.choice(WRITEBACK_LAYERS, INFO_DEGREE, replace=False) for _ in range(WRITEBACK_KCOLS)]
        counts = np.bincount(np.concatenate(picks), minlength=WRITEBACK_LAYERS)
        if counts.min() >= 2:
            break
    for column, chosen in enumerate(picks):
        for layer in chosen:
            layers[layer].append((column, int(rng.integers(0, codes.Z))))

    # parity column K + i closes layer i, and layer i + 1 takes it again
    for layer in range(WRITEBACK_LAYERS):
        parity = WRITEBACK_KCOLS + layer
        if layer > 0:
            layers[layer].append((parity - 1, int(rng.integers(0, codes.Z))))
        layers[layer].append((parity, int(rng.integers(0, codes.Z))))
    for layer in layers:
        rng.shuffle(layer)

    index = int(rng.integers(10, 16))
    base = int(rng.integers(2000, 3001))
    betas = [int(b) for b in rng.integers(codes.BETA_MIN, codes.BETA_MAX + 1, WRITEBACK_LAYERS)]
    return codes.Code(index, 'n1536_r13_24_loaded', WRITEBACK_COLS, WRITEBACK_KCOLS,
                      [[(int(c), int(s)) for c, s in layer] for layer in layers], base, betas)


# BACK-TO-BACK BURSTS ON TWO FAST CARRIERS

WRITEBACK_BURST = 504       # symbols of the 16APSK N = 1,536 burst at L0 = 64
WRITEBACK_SUPERFRAME = 4400  # symbols of the 8 Msym/s carrier


def _slots(rng, carrier, vno, span):
    """Bursts back to back with random gaps, so decode ends and dmp writes meet at many clock offsets."""
    slots = []
    start = int(rng.integers(20, 80))
    while start + WRITEBACK_BURST + 80 < span:
        slots.append(gen.Slot(carrier, vno, start, WRITEBACK_BURST + 4, 0x10))
        start += WRITEBACK_BURST + int(rng.integers(8, 60))
    return slots


def ldpc_writeback_busy(name='ldpc_writeback_busy', superframes=36):
    """16APSK bursts on the loaded code fill a 16 Msym/s and an 8 Msym/s carrier, so dmp writes the LLR buffer
    while the decodes end and write their words back. Gaps and Es/N0 are drawn per burst."""
    base = _base()
    rng = gen.rng_for(name + '/impairments')
    code = writeback_code(name)
    level = 3500.0
    carriers = [
        gen.Carrier(index=0, rate=16e6, centre=-14e6, rolloff=1, uwsel=0, l0=64, win=16, loop=0xA5, amplitude=level),
        gen.Carrier(index=1, rate=8e6, centre=12e6, rolloff=1, uwsel=2, l0=64, win=16, loop=0xA5, amplitude=level),
    ]
    vnos = [base.Vno(1, ring_base=0x10000000, ring_log2=11, ring_stride=4, plan_base=0, plan_cap=32),
            base.Vno(2, ring_base=0x10100000, ring_log2=11, ring_stride=4, plan_base=64, plan_cap=16)]
    modcods = {4: (1 << 16) | (91 << 6) | (code.index << 2) | 2}
    plans = [_slots(rng, 0, 1, 2 * WRITEBACK_SUPERFRAME) + _slots(rng, 1, 2, WRITEBACK_SUPERFRAME)
             for _ in range(superframes)]
    sends = [[base.Transmit(modcod_index=4, impairment=channel.Impairment(
        esno_db=float(rng.uniform(9.0, 13.0)), freq_hz=float(rng.uniform(-20000, 20000)),
        phase=float(rng.uniform(0, 6.28)), timing=float(rng.uniform(-0.3, 0.3)))) for _ in plan] for plan in plans]
    phase = base.Phase(superframe_symbols=WRITEBACK_SUPERFRAME, plans=plans, sends=sends, swap_each=True)
    sigma = channel.sigma_for(11.0, level, 16e6)
    return base.Scenario(name, carriers, vnos, modcods, [code.index], [phase], noise_sigma=sigma,
                         loaded_codes=[code])


def _base():
    # imported late, because scenario.py imports this module for its table
    from . import scenario
    return scenario


SCENARIOS = {
    'ldpc_writeback_busy': ldpc_writeback_busy,
}
