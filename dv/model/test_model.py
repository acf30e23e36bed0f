import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

# Every check here is an assert, so a run with assertions compiled out (python -O or PYTHONOPTIMIZE)
# would check nothing and still print PASS.
if not __debug__:
    sys.exit('FAIL %s: assertions are compiled out (python -O or PYTHONOPTIMIZE)' % os.path.basename(__file__))

from dbd_model import channel, codes, constellation, crc, fx, gen, rm  # noqa: E402


# FIXED-POINT HELPERS

def test_fx():
    assert list(fx.shr_round([-3, -2, -1, 1, 2, 3], 1)) == [-1, -1, 0, 1, 1, 2]
    assert list(fx.shr_round_even([1, 3, 5, -1], 1)) == [0, 2, 2, 0]
    assert list(fx.shr_round_away([-3, 3], 1)) == [-2, 2]
    assert list(fx.shr_floor([-1, 1], 1)) == [-1, 0]
    assert list(fx.sat([40000, -40000, 5], 16)) == [32767, -32768, 5]
    assert list(fx.wrap([32768, -32769], 16)) == [-32768, 32767]
    assert fx.hexw(-2, 16) == 'fffe' and fx.hexw(5, 36) == '000000005'
    assert fx.bits_to_int(fx.int_to_bits(0x2D, 6)) == 0x2D


# CONSTELLATION LABELS

def test_labels():
    qpsk = constellation.points('qpsk')
    s = 1 / np.sqrt(2)
    # label index b0 + 2 b1, with b1 on the sign of I and b0 on the sign of Q
    assert np.allclose(qpsk, [s + 1j * s, s - 1j * s, -s + 1j * s, -s - 1j * s])
    for q in range(4):
        assert np.isclose(constellation.qpsk_point(q), ((1 - 2 * (q & 1)) + 1j * (1 - 2 * (q >> 1))) * s)

    psk8 = constellation.points('8psk')
    # label string b0 b1 b2 = 011 is the third Gray entry, g = 2
    assert np.isclose(psk8[0b110], np.exp(1j * 2 * np.pi / 4))
    for g in range(8):
        a = constellation.GRAY3.index(constellation.GRAY3[g])
        assert a == g
    ring = np.angle(psk8) % (2 * np.pi)
    order = np.argsort(ring)
    for index in range(8):
        a, b = order[index], order[(index + 1) % 8]
        assert bin(int(a) ^ int(b)).count('1') == 1

    gamma = 2.85
    apsk = constellation.points('16apsk', gamma)
    assert np.isclose(np.mean(np.abs(apsk) ** 2), 1.0)
    radii = np.sort(np.abs(apsk))
    assert np.isclose(radii[-1] / radii[0], gamma)
    inner = [label for label in range(16) if np.isclose(abs(apsk[label]), radii[0])]
    assert sorted(inner) == [0b0011, 0b0111, 0b1011, 0b1111]
    outer = [label for label in range(16) if label not in inner]
    angle = np.angle(apsk[outer]) % (2 * np.pi)
    order = [outer[i] for i in np.argsort(angle)]
    assert np.isclose(np.sort(angle)[0], np.pi / 12)
    for index in range(12):
        a, b = order[index], order[(index + 1) % 12]
        assert bin(a ^ b).count('1') == 1, (a, b)

    # Q3.5 code of the ring ratio gives the same map
    assert np.allclose(constellation.points('16apsk', 96), constellation.points('16apsk', 3.0))

    bits = np.random.default_rng(1).integers(0, 2, (50, 4))
    symbols = constellation.map_bits('16apsk', bits, gamma)
    assert np.array_equal(constellation.demap_hard('16apsk', symbols, gamma), bits)


# RM AND CRC

def test_rm_crc():
    for h6 in range(64):
        bits = rm.encode(h6)
        expect = [((h6 >> 5) & 1) ^ (bin((h6 & 31) & k).count('1') & 1) for k in range(32)]
        assert list(bits) == expect
    distances = [np.count_nonzero(rm.encode(a) != rm.encode(b))
                 for a in range(64) for b in range(a + 1, 64)]
    assert min(distances) == 16

    text = np.unpackbits(np.frombuffer(b'123456789', dtype=np.uint8))
    assert crc.crc16(text) == 0x29B1

    rng = gen.rng_for('crc_check')
    info = gen.payload_bits(rng, 768)
    assert crc.check(info)
    info[5] ^= 1
    assert not crc.check(info)


# ROUND TRIP THROUGH A FLOAT RECEIVER

def float_receiver(samples, first, carrier, times, freq_hz):
    n = np.arange(len(samples)) + first
    base = samples * np.exp(-2j * np.pi * carrier.centre * n / gen.FS)
    per = carrier.clocks_per_symbol
    taps = gen.rrc(np.arange(-10 * per, 10 * per + 1) / per, carrier.beta) / per
    filtered = np.convolve(base, taps, mode='same')
    picks = np.round(times - first).astype(int)
    values = filtered[picks] / carrier.amplitude
    return values * np.exp(-2j * np.pi * freq_hz * (times - times[0]) / gen.FS)


def test_round_trip():
    table = codes.load()
    code = next(c for c in table.values() if c.N == 1536 and abs(c.rate - 0.5) < 1e-9)
    rng = gen.rng_for('round_trip')
    uw = gen.uw_table('uw_test')
    carrier = gen.Carrier(index=0, rate=1e6, centre=-7.5e6, amplitude=2000.0, l0=64)
    for mod, gamma in (('qpsk', 0), ('8psk', 0), ('16apsk', 91)):
        modcod = gen.ModCod(mod=constellation.mod_code(mod), code=code.index, gamma=gamma)
        burst = gen.build_burst(rng, code, modcod, 3, 5, 0, 64, uw[1])
        assert crc.check(burst.info_bits)
        assert not codes.syndrome(code, burst.codeword).any()
        assert burst.n_symbols == gen.burst_symbols(64, code.N, modcod.m)

        impairment = channel.Impairment(esno_db=30.0, freq_hz=2000.0, phase=0.3, timing=0.1)
        first_clock = 4000.25
        start, wave = channel.burst_waveform(burst, carrier, first_clock, impairment, rng)
        sigma = channel.sigma_for(impairment.esno_db, carrier.amplitude, carrier.rate)
        noisy = channel.add_noise(wave, sigma, rng)
        times = channel.symbol_times(first_clock, burst.n_symbols, carrier.clocks_per_symbol, impairment)
        received = float_receiver(noisy, start, carrier, times, impairment.freq_hz)

        # phase from the preamble, then hard decisions everywhere
        rotation = np.angle(np.sum(received[:64] * np.conj(burst.symbols[:64])))
        received = received * np.exp(-1j * rotation)
        assert abs(rotation - impairment.phase) < 0.05
        evm = np.sqrt(np.mean(np.abs(received - burst.symbols) ** 2))
        assert evm < 0.1, evm

        header = received[64:96] * np.exp(-1j * (np.pi / 4 + np.arange(32) * np.pi / 2))
        h6, distance = rm.decode(header.real)
        assert h6 == burst.header and distance == 0

        payload = gen.strip_pilots(received[96:])
        bits = constellation.demap_hard(modcod.mod, payload, gamma)
        assert np.array_equal(gen.deinterleave(bits), burst.codeword)
        assert np.array_equal(burst.codeword[:code.K], burst.info_bits)


def main():
    tests = [test_fx, test_labels, test_rm_crc, test_round_trip]
    for test in tests:
        test()
        print('ok', test.__name__)
    print('PASS test_model')


if __name__ == '__main__':
    main()
