import numpy as np

from . import fx

NCAR = 8
CALENDAR = 64
FIFO_DEPTH = 16
PIPE_LATENCY = 15
STEP_ONE = 1 << 30
MU_MASK = (1 << 30) - 1

# RRC taps r[0] .. r[16], r[32 - m] = r[m]
RRC_HALF = {
    0: (-48, 119, -19, -111, 130, 21, -278, 200, 448, -621, -617, 1389, 762, -3023, -860, 10263, 17260),
    1: (-83, 48, 88, -124, -25, 153, -123, -48, 348, -300, -616, 1072, 871, -2795, -1054, 10206, 17535),
    2: (51, -64, 4, 61, -96, 45, 123, -190, 33, 157, -417, 419, 935, -2213, -1387, 9952, 17940),
}


def rrc_taps(rolloff):
    half = np.array(RRC_HALF[2 if rolloff == 3 else rolloff], dtype=np.int64)
    return np.concatenate([half, half[-2::-1]])


# FARROW RESAMPLER

def clamp_step(step):
    """A step outside 1.0 to 2.0 is used as the nearer limit."""
    return min(max(int(step), STEP_ONE), 2 * STEP_ONE)


def schedule(step, inputs):
    """Newest input j_k and fraction mu_k (Q0.30) of every output that the inputs allow."""
    step = clamp_step(step)
    if inputs < 2:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int64)
    # j_k = 1 + floor(k step / 2^30) must not pass the newest input
    count = (((inputs - 1) << 30) - 1) // step + 1
    total = np.arange(count, dtype=np.int64) * np.int64(step)
    return 1 + (total >> 30), total & MU_MASK


def _horner(mu16, product):
    return fx.shr_round(mu16 * product, 16)


def cubic(x_m1, x_0, x_1, x_2, mu):
    mu16 = np.asarray(mu, dtype=np.int64) >> 14
    d1 = x_1 - x_m1
    d2 = 2 * x_m1 - 5 * x_0 + 4 * x_1 - x_2
    d3 = x_2 - x_m1 + 3 * (x_0 - x_1)
    a = d2 + _horner(mu16, d3)
    b = d1 + _horner(mu16, a)
    return fx.sat(fx.shr_floor(2 * x_0 + _horner(mu16, b) + 1, 1), 16)


def farrow(samples, step):
    """Resample one epoch's ddc samples; returns (y, newest input index)."""
    samples = np.asarray(samples, dtype=np.int64)
    newest, mu = schedule(step, len(samples))
    padded = np.concatenate([np.zeros(3, dtype=np.int64), samples])
    base = newest + 3
    y = cubic(padded[base - 3], padded[base - 2], padded[base - 1], padded[base], mu)
    return y, newest


def rrc_filter(y, rolloff):
    taps = rrc_taps(rolloff)
    acc = np.convolve(np.asarray(y, dtype=np.int64), taps)[:len(y)]
    return fx.sat(fx.shr_round(acc, 15), 16)


def marks(newest, sf, sfn):
    """Superframe mark of each output from the marks of the inputs it read, newer wins."""
    out_sf = np.zeros(len(newest), dtype=np.int64)
    out_sfn = np.zeros(len(newest), dtype=np.int64)
    sf = np.asarray(sf, dtype=np.int64)
    previous = -1
    marked = np.flatnonzero(sf)
    for k, last in enumerate(newest):
        hits = marked[(marked > previous) & (marked <= last)]
        if len(hits):
            out_sf[k] = 1
            out_sfn[k] = int(sfn[hits[-1]])
        previous = last
    return out_sf, out_sfn


def fifo_marks(sf, sfn, accepted):
    """Marks of the samples a full FIFO dropped move to the next accepted sample, newer wins.

    Returns sf and sfn of the accepted samples only."""
    out_sf = []
    out_sfn = []
    held = None
    for mark, number, kept in zip(sf, sfn, accepted):
        if not kept:
            if mark:
                held = int(number)
            continue
        if mark:
            out_sf.append(1)
            out_sfn.append(int(number))
        elif held is not None:
            out_sf.append(1)
            out_sfn.append(held)
        else:
            out_sf.append(0)
            out_sfn.append(0)
        held = None
    return np.array(out_sf, dtype=np.int64), np.array(out_sfn, dtype=np.int64)


def epoch(i, q, sf, sfn, step, rolloff, accepted=None):
    """Bit-exact outputs of one epoch: dict of i, q, count, sf, sfn and newest input index.

    accepted flags the input samples that found room in the FIFO (all when None); the newest
    index counts accepted samples only."""
    if accepted is not None:
        keep = np.asarray(accepted, dtype=bool)
        sf, sfn = fifo_marks(sf, sfn, keep)
        i = np.asarray(i, dtype=np.int64)[keep]
        q = np.asarray(q, dtype=np.int64)[keep]
    y_i, newest = farrow(i, step)
    y_q, _ = farrow(q, step)
    out_sf, out_sfn = marks(newest, sf, sfn)
    return {
        'i': rrc_filter(y_i, rolloff),
        'q': rrc_filter(y_q, rolloff),
        'count': (np.arange(len(newest), dtype=np.int64) + 1) & 0xFFFFFFFF,
        'sf': out_sf,
        'sfn': out_sfn,
        'newest': newest,
    }


# CALENDAR

def entries_needed(rate):
    """Calendar entries for a carrier at this symbol rate."""
    return int(np.ceil(CALENDAR * 2 * rate / 80e6)) + 1


def max_gap(entries):
    return int(np.ceil(CALENDAR / (entries - 1)))


def calendar_gaps(slots):
    slots = sorted(slots)
    return [((slots[(n + 1) % len(slots)] - slots[n]) % CALENDAR) or CALENDAR for n in range(len(slots))]


def _place(table, carrier, count):
    """Try every phase for evenly spread entries, nudging each into a free neighbour."""
    for phase in range(CALENDAR):
        trial = list(table)
        slots = []
        for index in range(count):
            want = (index * CALENDAR) // count + phase
            for offset in (0, 1, -1, 2, -2, 3, -3):
                slot = (want + offset) % CALENDAR
                if trial[slot] is None:
                    trial[slot] = carrier
                    slots.append(slot)
                    break
        if len(slots) == count and max(calendar_gaps(slots)) <= max_gap(count):
            return trial
    return None


def build_calendar(needs):
    """Spread entries of each carrier evenly. needs: {carrier: entries}. Returns 64 words."""
    table = [None] * CALENDAR
    for carrier, count in sorted(needs.items(), key=lambda item: (-item[1], item[0])):
        placed = None
        for extra in range(0, 4):
            if sum(1 for entry in table if entry is None) < count + extra:
                break
            placed = _place(table, carrier, count + extra)
            if placed is not None:
                break
        if placed is None:
            raise ValueError('calendar cannot hold carrier %d with %d entries' % (carrier, count))
        table = placed
    return [0 if entry is None else (8 | entry) for entry in table]


# FILTER DELAY

def filter_delay(decim, cps, mu=0.0, rounding=0, older=0):
    """Group delay of the ddc and mf chain in clocks, for CAR_DUEOFS."""
    period = 1 << decim
    return 8 * (period - 1) + rounding + (2 - mu - older) * period + 8 * cps
