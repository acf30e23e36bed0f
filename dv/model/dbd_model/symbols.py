import math

import numpy as np

from . import dmp, rm

KIND_PRE = 0
KIND_HDR = 1
KIND_PAY = 2
KIND_END = 3


def qpsk(index):
    index = np.asarray(index, dtype=np.int64)
    return ((1 - 2 * (index & 1)) + 1j * (1 - 2 * ((index >> 1) & 1))) / math.sqrt(2)


def burst(rng, l0, h6, mc, segments, freq=0.0, phase=0.0, amplitude=8000.0, esno_db=20.0,
          end_code=0, header_flips=0, extra_pay=0, uw=None, drift=0.0, phase_noise=0.0):
    """Symbol stream of one burst as det sends it: list of (kind, last, i, q, tag).

    freq in cycles per symbol and drift, a linear frequency ramp, in cycles per symbol squared.
    phase_noise is the Wiener increment in radians rms per symbol. segments whole 68-symbol blocks
    of payload, then extra_pay more payload symbols before the END marker (an unfinished segment).
    """
    uw = rng.integers(0, 4, l0) if uw is None else np.asarray(uw[:l0])
    header_bits = rm.encode(h6).astype(np.int64)
    if header_flips:
        header_bits[rng.choice(32, header_flips, replace=False)] ^= 1
    k = np.arange(32)
    header = (1 - 2 * header_bits) * np.exp(1j * (np.pi / 4 + k * np.pi / 2))
    m = dmp.bits_per_symbol(mc)
    payload = []
    for _ in range(segments):
        payload.extend(dmp.symbol_points(mc, rng.integers(0, 2, 64 * m)))
        payload.extend([qpsk(0)] * 4)
    if extra_pay:
        data = dmp.symbol_points(mc, rng.integers(0, 2, 64 * m))
        payload.extend((list(data) + [qpsk(0)] * 4)[:extra_pay])
    values = np.concatenate([qpsk(uw), header, np.array(payload, dtype=complex)])
    n = np.arange(len(values))
    sigma = amplitude * math.sqrt(0.5 / 10 ** (esno_db / 10))
    noise = sigma * (rng.standard_normal(len(values)) + 1j * rng.standard_normal(len(values)))
    angle = 2 * math.pi * freq * n + phase
    if drift:
        angle = angle + math.pi * drift * n * n
    if phase_noise > 0.0:
        # drawn after the noise, so streams without phase noise keep their values
        angle = angle + np.concatenate([[0.0], np.cumsum(rng.normal(0.0, phase_noise, len(values) - 1))])
    received = amplitude * values * np.exp(1j * angle) + noise
    i_values = np.clip(np.floor(received.real + 0.5), -32768, 32767).astype(np.int64)
    q_values = np.clip(np.floor(received.imag + 0.5), -32768, 32767).astype(np.int64)

    stream = []
    for index in range(len(values)):
        if index < l0:
            stream.append((KIND_PRE, int(index == l0 - 1), i_values[index], q_values[index], int(uw[index])))
        elif index < l0 + 32:
            stream.append((KIND_HDR, int(index == l0 + 31), i_values[index], q_values[index], 0))
        else:
            last = int(index == len(values) - 1 and end_code == 0 and extra_pay == 0)
            stream.append((KIND_PAY, last, i_values[index], q_values[index], 0))
    stream.append((KIND_END, 1, end_code, 0, end_code))
    return stream
