from dataclasses import dataclass

import numpy as np

from . import gen

FS = gen.FS


@dataclass
class Impairment:
    esno_db: float = 20.0
    freq_hz: float = 0.0             # carrier offset at the first preamble symbol
    doppler_hz_per_s: float = 0.0    # linear frequency ramp over the burst
    phase: float = 0.0               # radians at the first preamble symbol
    phase_noise: float = 0.0         # Wiener increment, radians rms per symbol
    timing: float = 0.0              # symbols added to every pulse centre
    clock_ppm: float = 0.0           # symbol clock error


# SHIP MOTION AND OSCILLATOR

LIGHT = 299792458.0
GRAVITY = 9.81


def doppler_hz(velocity, carrier_hz):
    """Shift of a carrier sent from an antenna moving at `velocity` m/s along the line of sight."""
    return velocity * carrier_hz / LIGHT


def wiener_rate(level_dbc, offset_hz):
    """Phase diffusion in rad^2/s of an oscillator whose 1/f^2 phase noise is `level_dbc` dBc/Hz at `offset_hz`."""
    return 4.0 * np.pi ** 2 * offset_hz ** 2 * 10.0 ** (level_dbc / 10.0)


def phase_noise_per_symbol(diffusion, rate):
    """Wiener increment in radians rms per symbol, the unit of Impairment.phase_noise."""
    return float(np.sqrt(diffusion / rate))


# A ship's terminal on the Ku-band uplink at 14 GHz. Heave of 2 m at a 6 s period and roll of 20 degrees at
# 8 s with the antenna 30 m above the roll axis move it by up to 10 m/s along the line of sight with up to
# 0.9 g, so the Doppler shift reaches 480 Hz and its ramp 400 Hz/s. The BUC has -75 dBc/Hz at 10 kHz on a
# 1/f^2 slope, a Wiener process of 125 rad^2/s or 11 mrad rms per symbol at 1 Msym/s.
KU_UPLINK_HZ = 14e9
HEAVE_M, HEAVE_S = 2.0, 6.0
ROLL_RAD, ROLL_S, ROLL_LEVER_M = np.radians(20.0), 8.0, 30.0
BUC_DBC, BUC_OFFSET_HZ = -75.0, 10e3


def ship_motion(rng, carrier_hz=KU_UPLINK_HZ):
    """(Doppler shift in Hz, ramp in Hz/s) of one burst, with the ship at a random point of its heave and roll."""
    heave, roll = rng.uniform(0.0, 2 * np.pi, 2)
    heave_w, roll_w = 2 * np.pi / HEAVE_S, 2 * np.pi / ROLL_S
    swing = ROLL_LEVER_M * ROLL_RAD
    velocity = HEAVE_M * heave_w * np.sin(heave) + swing * roll_w * np.sin(roll)
    acceleration = HEAVE_M * heave_w ** 2 * np.cos(heave) + swing * roll_w ** 2 * np.cos(roll)
    return float(doppler_hz(velocity, carrier_hz)), float(doppler_hz(acceleration, carrier_hz))


def buc_phase_noise(rate):
    return phase_noise_per_symbol(wiener_rate(BUC_DBC, BUC_OFFSET_HZ), rate)


def esno_of(amplitude, sigma, rate):
    """Es/N0 in dB of a carrier of rms amplitude over a per-sample noise sigma, the inverse of amplitude_for."""
    return float(10.0 * np.log10(amplitude * amplitude * FS / (sigma * sigma * rate)))


def amplitude_for(esno_db, sigma, rate):
    """Carrier rms amplitude in LSB that gives Es/N0 over a per-sample noise sigma (complex)."""
    return np.sqrt(10.0 ** (esno_db / 10.0) * sigma * sigma * rate / FS)


def sigma_for(esno_db, amplitude, rate):
    return amplitude / np.sqrt(10.0 ** (esno_db / 10.0) * rate / FS)


def symbol_times(first_clock, count, clocks_per_symbol, impairment):
    period = clocks_per_symbol * (1.0 + impairment.clock_ppm * 1e-6)
    return first_clock + impairment.timing * clocks_per_symbol + np.arange(count) * period


def burst_waveform(burst, carrier, first_clock, impairment, rng, span=10):
    """Return (start clock, complex samples in LSB) of one burst on its carrier."""
    times = symbol_times(first_clock, burst.n_symbols, carrier.clocks_per_symbol, impairment)
    reach = span * carrier.clocks_per_symbol
    start = int(np.floor(times[0] - reach))
    stop = int(np.ceil(times[-1] + reach)) + 1
    base = gen.shape(burst.symbols, times, carrier.rate, carrier.beta, start, stop - start, span)

    t = (np.arange(start, stop) - first_clock) / FS
    phase = impairment.phase + 2 * np.pi * (impairment.freq_hz * t +
                                            0.5 * impairment.doppler_hz_per_s * t * t)
    if impairment.phase_noise > 0.0:
        step = impairment.phase_noise / np.sqrt(carrier.clocks_per_symbol)
        walk = np.cumsum(rng.normal(0.0, step, len(t)))
        walk -= walk[int(np.clip(round(first_clock) - start, 0, len(t) - 1))]
        phase = phase + walk
    mixer = np.exp(1j * (phase + 2 * np.pi * carrier.centre * np.arange(start, stop) / FS))
    return start, carrier.amplitude * base * mixer


def add_noise(samples, sigma, rng):
    if sigma <= 0.0:
        return samples
    noise = rng.normal(0.0, sigma / np.sqrt(2.0), (2, len(samples)))
    return samples + noise[0] + 1j * noise[1]


def add_band_noise(samples, sigma, bands, rng):
    """White noise of per-sample sigma over the slice, kept only inside the (centre, width) bands.

    N0 inside each band is that of the white noise, so Es/N0 is unchanged while the ADC sees
    far less total power than a full 80 MHz noise floor.
    """
    if sigma <= 0.0:
        return samples
    count = len(samples)
    noise = rng.normal(0.0, sigma / np.sqrt(2.0), (2, count))
    spectrum = np.fft.fft(noise[0] + 1j * noise[1])
    freqs = np.fft.fftfreq(count, 1.0 / FS)
    keep = np.zeros(count, dtype=bool)
    for centre, width in bands:
        offset = (freqs - centre + FS / 2) % FS - FS / 2
        keep |= np.abs(offset) <= width / 2
    spectrum[~keep] = 0.0
    return samples + np.fft.ifft(spectrum)


def to_adc(samples, bits=16):
    """Round to the ADC grid and clip, returning (I, Q) integer arrays."""
    top = (1 << (bits - 1)) - 1
    i = np.clip(np.floor(samples.real + 0.5), -top - 1, top).astype(np.int64)
    q = np.clip(np.floor(samples.imag + 0.5), -top - 1, top).astype(np.int64)
    return i, q
