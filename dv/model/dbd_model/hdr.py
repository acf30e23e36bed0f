from dataclasses import dataclass, field

import numpy as np

from . import rm
from .codes import DIR_LAYERS_LSB

EVT_HDR_ERROR = 6
EVT_HDR_MISMATCH = 7

MC_VALID_BIT = 16
PAYLOAD_SYMBOLS = {(0, 0): 816, (0, 1): 3264, (1, 0): 544, (1, 1): 2176, (2, 0): 408, (2, 1): 1632}


def soft_bits(i_values, q_values):
    soft = []
    for k, (i, q) in enumerate(zip(i_values, q_values)):
        i = int(i)
        q = int(q)
        soft.append([i + q, q - i, -(i + q), i - q][k % 4])
    return np.array(soft, dtype=np.int64)


def decode(i_values, q_values):
    """(H, re-encoded bits, distance) of 32 header symbols."""
    soft = soft_bits(i_values, q_values)
    spectrum = rm.fht(soft)
    best = int(np.argmax(np.abs(spectrum)))
    h6 = best | (32 if spectrum[best] < 0 else 0)
    bits = rm.encode(h6)
    hard = (soft < 0).astype(np.uint8)
    return h6, bits, int(np.count_nonzero(bits != hard))


def bits_word(bits):
    return sum(int(b) << k for k, b in enumerate(bits))


@dataclass
class Slot:
    vno: int
    slot: int
    length: int
    mcmask: int
    l0: int
    timing: int = 0
    sfn: int = 0
    sftime: int = 0


@dataclass
class Decision:
    car: int
    passed: bool
    bits: int
    mc: int
    h6: int
    distance: int
    event: int = None
    admission: dict = field(default_factory=dict)


def validate(h6, distance, slot, entry, dmax, directory):
    if distance > dmax:
        return EVT_HDR_ERROR
    if (h6 >> 3) & 7 != slot.vno:
        return EVT_HDR_MISMATCH
    mod = entry & 3
    layers = (directory[(entry >> 2) & 0xF] >> DIR_LAYERS_LSB) & 0x7F
    if not (entry >> MC_VALID_BIT) & 1 or mod == 3 or layers == 0:
        return EVT_HDR_MISMATCH
    if not (slot.mcmask >> (h6 & 7)) & 1:
        return EVT_HDR_MISMATCH
    long_bit = (entry >> 14) & 1
    if slot.l0 + 32 + PAYLOAD_SYMBOLS[(mod, long_bit)] > slot.length:
        return EVT_HDR_MISMATCH
    return None


class Unit:
    """Transaction model: MODCOD table, directory, per-carrier context, header decisions."""

    def __init__(self):
        self.table = [0] * 8
        self.directory = [0] * 16
        self.dmax = 0
        self.slots = {}
        self.freq = {}
        self.headers = {}
        self.results = []
        self.events = []
        self.admissions = []

    def config_write(self, address, data):
        if address > 7:
            return True
        self.table[address] = data & 0x17FFF
        return False

    def config_read(self, address):
        if address > 7:
            return 0, True
        return self.table[address], False

    def burst(self, car, slot):
        self.slots[car] = slot
        self.headers[car] = []

    def estimate(self, car, freq):
        self.freq[car] = freq

    def symbol(self, car, kind, last, i, q):
        if kind != 1:
            return None
        symbols = self.headers.setdefault(car, [])
        symbols.append((int(i), int(q)))
        if last:
            return self.decide(car)
        return None

    def decide(self, car):
        symbols = self.headers[car]
        self.headers[car] = []
        h6, bits, distance = decode([s[0] for s in symbols], [s[1] for s in symbols])
        slot = self.slots[car]
        entry = self.table[h6 & 7]
        event = validate(h6, distance, slot, entry, self.dmax, self.directory)
        decision = Decision(car, event is None, bits_word(bits), entry, h6, distance, event)
        self.results.append((car, int(event is None), decision.bits, entry))
        if event is not None:
            self.events.append((slot.vno, event))
        else:
            code = (entry >> 2) & 0xF
            decision.admission = dict(car=car, vno=slot.vno, slot=slot.slot, modcod=h6 & 7, mc=entry,
                                      dir=self.directory[code], timing=slot.timing, sfn=slot.sfn,
                                      sftime=slot.sftime, freq=self.freq.get(car, 0))
            self.admissions.append(decision.admission)
        return decision
