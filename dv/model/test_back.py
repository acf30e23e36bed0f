#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

# Every check here is an assert, so a run with assertions compiled out (python -O or PYTHONOPTIMIZE)
# would check nothing and still print PASS.
if not __debug__:
    sys.exit('FAIL %s: assertions are compiled out (python -O or PYTHONOPTIMIZE)' % os.path.basename(__file__))

from dbd_model import codes, crc, dmp, encoder, gen, hdr, ldpc, lre, records, rm, sch, trk  # noqa: E402

rng = gen.rng_for('test_back')
code_dict = codes.load()


# CRC
assert crc.crc16(crc.bytes_to_bits(b'123456789')) == 0x29B1
info = rng.integers(0, 2, 512).astype(np.uint8)
assert crc.crc16(crc.append_crc(info)) == 0

# REED-MULLER
for h6 in range(64):
    bits = rm.encode(h6)
    assert len(bits) == 32
    assert rm.decode(1.0 - 2 * bits) == (h6, 0)
    noisy = 1.0 - 2 * bits + rng.normal(0, 0.4, 32)
    assert rm.decode(noisy)[0] == h6
    wrong = bits.copy()
    wrong[rng.choice(32, 7, replace=False)] ^= 1
    assert hdr.decode(*np.array([[1, 1], [-1, 1], [-1, -1], [1, -1]])[np.arange(32) % 4].T
                      * (1 - 2 * wrong.astype(int)))[0] == h6
for a in range(64):
    for b in range(a + 1, 64):
        assert np.count_nonzero(rm.encode(a) != rm.encode(b)) >= 16

# CODES AND ENCODER
assert sorted(code_dict) == list(range(10))
for code in code_dict.values():
    assert code.N in (1536, 6144) and code.K == 64 * code.kcols
    h = code.parity_check_matrix()
    for trial in range(2):
        word = encoder.encode(code, rng.integers(0, 2, code.K))
        assert not (h.astype(np.int64) @ word % 2).any(), code.name
    image = codes.matrix_image(code_dict)
    again = codes.from_words(code.index, image, code.directory_entry())
    assert again.layers == code.layers and again.betas == code.betas
    assert ldpc.clocks_per_iteration(code) == code.clocks_per_iteration
    assert ldpc.cap_cost(code, 20) - 20 * code.clocks_per_iteration == code.overhead

# LDPC MODEL
short = code_dict[1]
info = rng.integers(0, 2, short.K).astype(np.uint8)
info[-16:] = crc.crc_bits(crc.crc16(info[:-16]))
word = encoder.encode(short, info)
clean = np.where(word == 1, -20, 20)
result = ldpc.decode(short, clean, 20)
assert (result.iterations, result.synd_ok, result.crc_ok) == (0, True, True)
assert (result.info_bits == info).all()
flipped = clean.copy()
flipped[rng.choice(short.N, 8, replace=False)] *= -1
result = ldpc.decode(short, flipped, 20)
assert result.iterations == 1 and result.synd_ok and result.crc_ok and (result.info_bits == info).all()
result = ldpc.decode(short, np.zeros(short.N, dtype=int), 5)
assert (result.iterations, result.synd_ok, result.crc_ok) == (0, True, False)
result = ldpc.decode(short, rng.integers(-32, 32, short.N), 0)
assert result.iterations == 1 and not result.synd_ok
assert ldpc.words_to_llr(ldpc.llr_words(flipped)).tolist() == flipped.tolist()

# DEMAPPER
for mod, ring in ((0, 0), (1, 0), (2, 91)):
    mc = mod | (ring << 6) | (1 << 16)
    bits = rng.integers(0, 2, 64 * dmp.bits_per_symbol(mc))
    points = dmp.symbol_points(mc, bits) * dmp.UNIT
    llr = dmp.burst_llr(np.round(points.real).astype(int), np.round(points.imag).astype(int), mc, 4096)
    assert ((llr < 0).astype(int) == bits).all()
    assert np.abs(llr).min() > 0

# ESTIMATOR
uw = rng.integers(0, 4, 64)
k = np.arange(64)
for offset in (-0.02, 0.0, 0.011, 0.028):
    r = 9000 * ((1 - 2 * (uw & 1)) + 1j * (1 - 2 * (uw >> 1))) / np.sqrt(2) * np.exp(2j * np.pi * offset * k + 0.7j)
    freq, theta = lre.estimate(np.round(r.real), np.round(r.imag), uw)
    assert abs(lre.freq_to_float(freq) - offset) < 2e-5
    assert abs(((theta / 65536.0 - 0.7 / (2 * np.pi) + 0.5) % 1.0) - 0.5) < 2e-3

# TRACKING ESTIMATE
for esno_db in (5.0, 12.0, 20.0):
    points = 4096 * np.exp(1j * np.pi / 4) * np.ones(4096)
    noise = 4096 * np.sqrt(0.5 / 10 ** (esno_db / 10)) * (rng.standard_normal(4096) + 1j * rng.standard_normal(4096))
    power = energy = 0
    for start in range(0, 4096, 64):
        block = trk.Block()
        for value in np.round(points[start:start + 64] + noise[start:start + 64]):
            block.add(int(value.real), int(value.imag), 1, 1)
        power += trk.block_power(trk.cordic(block.c_re, block.c_im)[1], block.count)
        energy += block.energy
    esno, scale = trk.estimate(power, energy, 4096, 64)
    assert abs(esno / 256.0 - esno_db) < 0.3, (esno / 256.0, esno_db)
    assert abs(scale - 4096 * 10 ** (esno / 2560.0) / 8) < 0.02 * scale + 2

# RECORDS
rec = records.Record(seq=7, vno=3, carrier=5, sfn=2, slot=1000, modcod=4, mod=2, code=3, long=0, sftime=123456789,
                     esno=-300, timing=-5, freq=-12345, iterations=6, synd_ok=1, crc_ok=1, clocks=810,
                     info_bits=info)
data = records.record_bytes(rec)
assert len(data) == 64 + short.K // 8
back = records.parse(data)
assert (back.seq, back.vno, back.carrier, back.esno, back.freq, back.timing, back.clocks) == (7, 3, 5, -300, -12345, -5, 810)
assert (back.info_bits == info).all()
assert records.axi_bursts(0x1FC0, 64 + 96) == [(0x1FC0, 8), (0x2000, 12)]

# SCHEDULER
scheduler = sch.Scheduler(quota=[8, 8, 2, 0, 0, 0, 0, 0])
mc_short = 2 | (3 << 2) | (1 << 16)
grants = [scheduler.admit(2, mc_short)[0] for _ in range(3)]
assert grants == [True, True, False] and scheduler.drops[2]['quota'] == 1
assert scheduler.admit(0, mc_short | (1 << 14))[0] and scheduler.used[0] == 4
assert not scheduler.admit(3, mc_short)[0]

# isolation case: VNO 0 always at the cap, VNO 1 stopping early, both backlogged
isolation = sch.Scheduler(quota=[40, 40, 0, 0, 0, 0, 0, 0], quantum=[4096] * 8)
fast = code_dict[3]
at_cap = ldpc.cap_cost(fast, 20)
assert at_cap <= 4096


def refill(clock, scheduler):
    for vno in (0, 1):
        while len(scheduler.fifo[vno]) < 4:
            granted, index = scheduler.admit(vno, mc_short)
            assert granted
            scheduler.demap_end(index, 0, 0)


def decoder_cost(desc):
    iterations = 20 if desc.vno == 0 else int(rng.integers(3, 9))
    return iterations, ldpc.decode_clocks(fast, iterations, 20)


horizon = 800000
intervals = sch.serve(isolation, refill, decoder_cost, horizon)
for begin, served in sch.window_shares(intervals, 160000, 20000, horizon):
    share = (served.get(0, 0) + served.get(1, 0)) / 2
    assert abs(served.get(1, 0) - share) <= 0.1 * share, (begin, served)
    assert abs(served.get(1, 0) - share) <= 4096 + at_cap

print('PASS test_back')
