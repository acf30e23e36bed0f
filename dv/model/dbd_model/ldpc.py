from dataclasses import dataclass

import numpy as np

from . import codes as codes_module
from . import crc as crc_module

LLR_BITS = 6
POST_MAX = 127
MSG_MAX = 31
WORD_BITS = 384
CLOCKS_MAX = (1 << 20) - 1

# pipeline timing, clocks after the read of an edge
CHECK_WRITE = 3
REPLAY_EARLIEST = 4
REPLAY_WRITE = 2
DECISION_DELAY = 3
LOAD_DELAY = 4
WRITEBACK_LAST = 2
WRITEBACK_WORD_COLS = 6


@dataclass
class Result:
    iterations: int
    synd_ok: bool
    crc_ok: bool
    info_bits: np.ndarray
    clocks: int = 0

    def words(self):
        return hd_words(self.info_bits)


def hd_words(info_bits):
    info_bits = np.asarray(info_bits, dtype=np.uint8)
    count = -(-len(info_bits) // WORD_BITS)
    padded = np.zeros(count * WORD_BITS, dtype=np.uint8)
    padded[:len(info_bits)] = info_bits
    words = []
    for w in range(count):
        value = 0
        for j in np.flatnonzero(padded[w * WORD_BITS:(w + 1) * WORD_BITS]):
            value |= 1 << int(j)
        words.append(value)
    return words


def llr_words(llr):
    """LLR buffer words of one codeword, LLR i of a word in bits [6i+5:6i]."""
    llr = np.asarray(llr, dtype=np.int64).reshape(-1, 64)
    words = []
    for row in llr:
        value = 0
        for lane, v in enumerate(row):
            value |= (int(v) & 0x3F) << (6 * lane)
        words.append(value)
    return words


def words_to_llr(words):
    out = []
    for value in words:
        for lane in range(64):
            v = (value >> (6 * lane)) & 0x3F
            out.append(v - 64 if v >= 32 else v)
    return np.array(out, dtype=np.int64)


class _Plan:
    """Per-code index tables, built once."""

    def __init__(self, code):
        self.indices = [codes_module.layer_bit_index(code, layer) for layer in code.layers]
        self.degrees = [len(layer) for layer in code.layers]
        self.all_index = np.concatenate([i.reshape(-1) for i in self.indices])


_plans = {}


def _plan(code):
    key = id(code)
    if key not in _plans:
        _plans[key] = (code, _Plan(code))
    return _plans[key][1]


def _syndrome_zero(code, plan, hard):
    ok = np.ones(hard.shape[0], dtype=bool)
    for index in plan.indices:
        ok &= ~np.bitwise_xor.reduce(hard[:, index], axis=1).any(axis=1)
    return ok


def _layer_update(posterior, message, index, beta):
    q = posterior[:, index] - message
    magnitude = np.minimum(np.abs(q), MSG_MAX)
    negative = q < 0
    first = np.argmin(magnitude, axis=1)
    min1 = np.take_along_axis(magnitude, first[:, None, :], axis=1)
    masked = magnitude.copy()
    np.put_along_axis(masked, first[:, None, :], MSG_MAX, axis=1)
    min2 = masked.min(axis=1, keepdims=True)
    parity = np.logical_xor.reduce(negative, axis=1, keepdims=True)
    is_first = np.arange(q.shape[1])[None, :, None] == first[:, None, :]
    value = np.where(is_first, np.maximum(min2 - beta, 0), np.maximum(min1 - beta, 0))
    new_message = np.where(parity ^ negative, -value, value)
    posterior[:, index] = np.clip(q + new_message, -POST_MAX, POST_MAX)
    return new_message


def decode_batch(code, llr, cap):
    """Sequential decoder on a batch of codewords. Returns (iterations, synd_ok, crc_ok, info bits)."""
    llr = np.atleast_2d(np.asarray(llr, dtype=np.int64))
    if llr.min() < -32 or llr.max() > 31:
        raise ValueError('channel LLR outside 6 bits')
    cap = max(1, int(cap))
    plan = _plan(code)
    batch = llr.shape[0]
    betas = code.betas
    posterior = llr.copy()
    messages = [np.zeros((batch,) + index.shape, dtype=np.int64) for index in plan.indices]
    iterations = np.zeros(batch, dtype=np.int64)
    synd_ok = np.zeros(batch, dtype=bool)
    output = np.zeros((batch, code.N), dtype=np.uint8)
    active = np.arange(batch)

    t = 0
    while active.size:
        hard = (posterior[active] < 0).astype(np.uint8)
        zero = _syndrome_zero(code, plan, hard)
        stop = zero | (t == cap)
        finished = active[stop]
        iterations[finished] = t
        synd_ok[finished] = zero[stop]
        output[finished] = hard[stop]
        active = active[~stop]
        if not active.size:
            break
        post = posterior[active]
        for layer, index in enumerate(plan.indices):
            messages[layer][active] = _layer_update(post, messages[layer][active], index, betas[layer])
        posterior[active] = post
        t += 1

    info = output[:, :code.K]
    crc_ok = np.array([crc_module.crc16(bits) == 0 for bits in info], dtype=bool)
    return iterations, synd_ok, crc_ok, info


def decode(code, llr, cap, with_clocks=True):
    iterations, synd_ok, crc_ok, info = decode_batch(code, llr, cap)
    result = Result(int(iterations[0]), bool(synd_ok[0]), bool(crc_ok[0]), info[0])
    if with_clocks:
        result.clocks = decode_clocks(code, result.iterations, cap)
    return result


# PIPELINE TIMING

def _issue_clocks(code, passes, update_passes, first_clock):
    """Clock of every read of every pass. Returns a list of per-pass lists."""
    pending_until = {}       # column -> first clock it may be read again, None while unknown
    replays = []             # (earliest start, columns in layer order)
    replay_free = first_clock
    reads = [[] for _ in range(passes)]
    layer_columns = []
    clock = first_clock
    schedule = [(p, position, column, position == len(layer) - 1)
                for p in range(1, passes + 1)
                for layer in code.layers
                for position, (column, _) in enumerate(layer)]
    cursor = 0
    while cursor < len(schedule):
        p, position, column, last = schedule[cursor]
        blocked = column in pending_until and (pending_until[column] is None or pending_until[column] > clock)
        first_read = False
        if not blocked:
            reads[p - 1].append(clock)
            cursor += 1
            first_read = position == 0
            if p in update_passes:
                pending_until[column] = None
                layer_columns.append(column)
                if last:
                    replays.append((clock + REPLAY_EARLIEST, layer_columns))
                    layer_columns = []
        if replays and replays[0][0] <= clock and replay_free <= clock and not first_read:
            _, columns = replays.pop(0)
            for j, replay_column in enumerate(columns):
                pending_until[replay_column] = clock + j + REPLAY_WRITE + 1
            replay_free = clock + len(columns)
        clock += 1
    return reads


_clock_cache = {}


def decode_clocks(code, iterations, cap):
    """Clocks from the dispatch transfer to the last write grant, both counted, grants at once."""
    cap = max(1, int(cap))
    key = (id(code), iterations, cap)
    if key not in _clock_cache:
        if iterations < cap:
            passes = iterations + 1
            update = set(range(1, passes + 1))
        else:
            passes = cap + 1
            update = set(range(1, cap + 1))
        first_read = code.cols + LOAD_DELAY
        reads = _issue_clocks(code, passes, update, first_read)
        decision = reads[-1][-1] + DECISION_DELAY
        last_grant = decision + code.kcols + WRITEBACK_LAST
        # a last word of one column is read only once the word before it is granted
        if code.kcols % WRITEBACK_WORD_COLS == 1:
            last_grant += 1
        _clock_cache[key] = min(last_grant + 1, CLOCKS_MAX)
    return _clock_cache[key]


def clocks_per_iteration(code, passes=6):
    reads = _issue_clocks(code, passes, set(range(1, passes + 1)), 0)
    starts = [r[0] for r in reads]
    return starts[-1] - starts[-2]


def cap_cost(code, cap):
    return decode_clocks(code, cap, cap)
