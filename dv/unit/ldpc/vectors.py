import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from dbd_model import codes, crc, dmp, encoder, gen, ldpc  # noqa: E402

STALL_ENTRY = 10
SINGLE_ENTRY = 11
THREE_EDGE_ENTRY = 12
SINGLE_COLUMN_ENTRIES = (12, 13, 14, 15)
RING_16APSK = 96          # ring ratio 3.0 in Q3.5
GRANT_STORM_CODES = (     # entry, C_K and base range
    (13, 7, (2000, 2600)),
    (14, 13, (2600, 3200)),
    (15, 19, (3200, 3800)),
)


# EXTRA CODE

class OtherFieldCode(codes.Code):
    """A code whose words before the last of each layer carry another offset field than the last word,
    which sets the layer's offset. The decoder must take the last word's field."""

    def matrix_words(self):
        words = super().matrix_words()
        position = 0
        for layer in self.layers:
            for word in range(position, position + len(layer) - 1):
                words[word] ^= 3 << codes.MTX_OFFSET_LSB
            position += len(layer)
        return words


def stalling_code(code_dict, base):
    """Rate 1/2 short code with each layer ordered so that its first read waits for the previous replay.
    Its layers take the offsets 1 to 4 in turn."""
    source = code_dict[1]
    layers = [list(layer) for layer in source.layers]
    count = len(layers)
    for number in range(count):
        following = {c for c, _ in layers[(number + 1) % count]}
        previous = {c for c, _ in source.layers[(number - 1) % count]}
        layers[number].sort(key=lambda edge: ((edge[0] in previous) * -2) + (edge[0] in following))
    betas = [codes.BETA_MIN + number % codes.BETA_MAX for number in range(count)]
    return OtherFieldCode(STALL_ENTRY, 'n1536_r1_2_stall', source.cols, source.kcols, layers, base, betas)


def single_edge_code(code_dict, base):
    """Rate 1/2 short code with one more layer holding a single edge, which forces column 0 to zero.
    The single edge's layer has offset 4 and the others 3."""
    source = code_dict[1]
    layers = [list(layer) for layer in source.layers] + [[(0, 5)]]
    betas = [3] * len(source.layers) + [codes.BETA_MAX]
    return codes.Code(SINGLE_ENTRY, 'n1536_r1_2_single', source.cols, source.kcols, layers, base, betas)


def single_edge_cases(rng, code_dict):
    cases = []
    source = code_dict[1]
    for esno_db in (1.8, 2.5, 6.0):
        info = rng.integers(0, 2, source.K).astype(np.uint8)
        info[:64] = 0
        info[-16:] = crc.crc_bits(crc.crc16(info[:-16]))
        codeword = encoder.encode(source, info)
        cases.append((SINGLE_ENTRY, 20, dmp.channel_llr(rng, mc_for(source, 0), codeword, esno_db)[0]))
    cases.append((SINGLE_ENTRY, 4, rng.integers(-32, 32, source.N)))
    return cases


def three_edge_code(base):
    """Eight layers of three edges on columns 3l to 3l + 2, so that neighbouring layers share no column and
    the issue never stalls. A layer's earliest replay then falls in the clock of a later layer's first read."""
    layers = [[(3 * layer + j, (19 * layer + 23 * j + 5) % codes.Z) for j in range(3)] for layer in range(8)]
    return codes.Code(THREE_EDGE_ENTRY, 'n1536_three_edge', 24, 12, layers, base, [1] * 8)


def three_edge_codeword(rng, code):
    """Random bits on the first two columns of each layer, and the third column set so every check holds."""
    bits = rng.integers(0, 2, code.N).astype(np.uint8)
    for layer in code.layers:
        index = codes.layer_bit_index(code, layer)
        bits[index[2]] = bits[index[0]] ^ bits[index[1]]
    return bits


def three_edge_cases(rng, code):
    cases = []
    for cap in (1, 5, 20):
        cases.append((THREE_EDGE_ENTRY, cap, rng.integers(-32, 32, code.N)))
    for cap in (0, 5, 20):
        signs = 1 - 2 * three_edge_codeword(rng, code).astype(np.int64)
        cases.append((THREE_EDGE_ENTRY, cap, np.clip(np.rint(signs * rng.normal(14.0, 6.0, code.N)), -32, 31)))
    return cases


def replay_meets_first_read(code):
    """True when the earliest replay of some layer falls in the clock of a layer's first read."""
    reads = ldpc._issue_clocks(code, 3, {1, 2, 3}, 0)
    firsts = set()
    lasts = []
    for pass_reads in reads:
        position = 0
        for layer in code.layers:
            firsts.add(pass_reads[position])
            lasts.append(pass_reads[position + len(layer) - 1])
            position += len(layer)
    return any(last + ldpc.REPLAY_EARLIEST in firsts for last in lasts)


def layer_stalls(code):
    """Clocks per iteration beyond one per edge, and the layers whose first read waits."""
    reads = ldpc._issue_clocks(code, 3, {1, 2, 3}, 0)[1]
    waits = []
    position = 0
    for layer in code.layers:
        if position and reads[position] - reads[position - 1] > 1:
            waits.append(True)
        elif position:
            waits.append(False)
        position += len(layer)
    return ldpc.clocks_per_iteration(code) - code.edges, waits


def single_column_code(rng, kcols=13, entry=None, bases=(2000, 3000)):
    """24 columns and kcols information columns, so the last write-back word holds one column when kcols mod 6
    is 1. The parity columns form a staircase, every information column sits in three layers, and shifts,
    offsets, base and directory entry (unless given) are random."""
    layer_count = 24 - kcols
    layers = [[] for _ in range(layer_count)]
    for column in range(kcols):
        for layer in rng.choice(layer_count, 3, replace=False):
            layers[layer].append((column, int(rng.integers(0, codes.Z))))
    for layer in range(layer_count):
        if layer:
            layers[layer].append((kcols + layer - 1, int(rng.integers(0, codes.Z))))
        layers[layer].append((kcols + layer, int(rng.integers(0, codes.Z))))
        layers[layer] = [layers[layer][i] for i in rng.permutation(len(layers[layer]))]
    betas = [int(rng.integers(codes.BETA_MIN, codes.BETA_MAX + 1)) for _ in range(layer_count)]
    edges = sum(len(layer) for layer in layers)
    base = int(rng.integers(bases[0], bases[1] - edges))
    if entry is None:
        entry = int(rng.choice(SINGLE_COLUMN_ENTRIES))
    return codes.Code(entry, 'n1536_single_column', 24, kcols, layers, base, betas)


def single_column_cases(rng, code):
    cases = []
    for esno_db, cap in ((9.0, 20), (7.0, 20), (5.0, 20), (4.0, 20), (3.0, 8), (2.0, 3), (6.0, 0), (6.0, 1)):
        cases.append((code.index, cap, channel_case(rng, code, 0, esno_db)))
    for _ in range(4):
        cases.append((code.index, int(rng.integers(0, 30)), channel_case(rng, code, int(rng.integers(0, 3)),
                                                                         rng.uniform(3.0, 9.0))))
    cases.append((code.index, 5, rng.integers(-32, 32, code.N)))
    return cases


# CASES

def info_with_crc(rng, k):
    info = rng.integers(0, 2, k).astype(np.uint8)
    info[-16:] = crc.crc_bits(crc.crc16(info[:-16]))
    return info


def mc_for(code, mod):
    long_bit = 1 if code.N == 6144 else 0
    return mod | (code.index << 2) | (RING_16APSK << 6) | (long_bit << 14) | (1 << 16)


def channel_case(rng, code, mod, esno_db):
    info = info_with_crc(rng, code.K)
    codeword = encoder.encode(code, info)
    return dmp.channel_llr(rng, mc_for(code, mod), codeword, esno_db)[0]


THRESHOLD_DB = {   # rough waterfall of each rate on QPSK, for picking Es/N0 near it
    'r1_3': -0.8, 'r1_2': 1.6, 'r2_3': 3.6, 'r3_4': 4.6, 'r5_6': 5.6,
}


def threshold(code):
    return THRESHOLD_DB[code.name.split('_')[1] + '_' + code.name.split('_')[2]]


def base_cases(rng, code_dict):
    cases = []
    for index in sorted(code_dict):
        code = code_dict[index]
        near = threshold(code)
        cases.append((index, 20, channel_case(rng, code, 0, near + 3.0)))
        cases.append((index, 20, channel_case(rng, code, 0, near)))
        cases.append((index, 8, channel_case(rng, code, 0, near - 2.0)))
    short = code_dict[1]
    cases.append((1, 0, channel_case(rng, short, 0, 1.5)))
    cases.append((1, 1, channel_case(rng, short, 0, 2.0)))
    cases.append((1, 1, channel_case(rng, short, 0, 8.0)))
    cases.append((1, 0, np.zeros(short.N, dtype=np.int64)))
    cases.append((1, 3, rng.integers(-32, 32, short.N)))
    cases.append((1, 63, np.where(rng.random(short.N) < 0.5, -32, 31)))
    cases.append((3, 20, channel_case(rng, code_dict[3], 2, 9.0)))
    cases.append((2, 20, channel_case(rng, code_dict[2], 1, 6.0)))
    return cases


def profile_cases(seed_name, rng, code_dict):
    cases = base_cases(rng, code_dict)
    if seed_name == 'calm_sea':
        for _ in range(12):
            index = int(rng.choice(sorted(code_dict)))
            cases.append((index, 20, channel_case(rng, code_dict[index], 0, threshold(code_dict[index]) + 2)))
    elif seed_name == 'rough_sea':
        for _ in range(12):
            index = int(rng.choice([0, 1, 2, 3, 4, STALL_ENTRY]))
            code = code_dict[index]
            cases.append((index, int(rng.integers(2, 30)), channel_case(rng, code, 0, threshold(code) - rng.random())))
    elif seed_name == 'long_codes':
        for index in (5, 6, 7, 8, 9):
            code = code_dict[index]
            cases.append((index, 20, channel_case(rng, code, 0, threshold(code) + 0.3)))
    else:
        for _ in range(10):
            index = int(rng.choice(sorted(code_dict)))
            code = code_dict[index]
            mod = int(rng.integers(0, 3))
            esno = threshold(code) + 3 * mod + rng.uniform(-1.5, 2.5)
            cases.append((index, int(rng.integers(0, 64)), channel_case(rng, code, mod, esno)))
    order = rng.permutation(len(cases))
    return [cases[i] for i in order]


# OUTPUT

def write(seed_name, out):
    rng = gen.rng_for('ldpc/' + seed_name)
    code_dict = codes.load()
    base = max(c.base + c.edges for c in code_dict.values())
    extra = stalling_code(code_dict, base)
    stalls, waits = layer_stalls(extra)
    if not all(waits):
        raise RuntimeError('stalling code does not stall in every layer')
    code_dict[STALL_ENTRY] = extra
    cases = profile_cases(seed_name, rng, code_dict)
    code_dict[SINGLE_ENTRY] = single_edge_code(code_dict, base + extra.edges)
    cases += single_edge_cases(rng, code_dict)
    if seed_name == 'three_edge_layers':
        three = three_edge_code(base + extra.edges + code_dict[SINGLE_ENTRY].edges)
        if not replay_meets_first_read(three):
            raise RuntimeError('no replay of the three-edge code meets a first read')
        code_dict[THREE_EDGE_ENTRY] = three
        cases += three_edge_cases(rng, three)
    if seed_name == 'single_column_word':
        single = single_column_code(rng)
        code_dict[single.index] = single
        cases += single_column_cases(rng, single)
        order = rng.permutation(len(cases))
        cases = [cases[i] for i in order]
    if seed_name == 'grant_storm':
        for entry, kcols, bases in GRANT_STORM_CODES:
            single = single_column_code(rng, kcols, entry, bases)
            code_dict[entry] = single
            cases += single_column_cases(rng, single)
        order = rng.permutation(len(cases))
        cases = [cases[i] for i in order]
    codes.write(code_dict, os.path.join(out, 'codes.txt'), '# written by dv/unit/ldpc/vectors.py')

    lines = ['# ldpc cases, seed %s' % seed_name]
    summary = {'cap': 0, 'stop': 0, 'crc_fail': 0}
    for number, (index, cap, llr) in enumerate(cases):
        code = code_dict[index]
        llr = np.asarray(llr, dtype=np.int64)
        result = ldpc.decode(code, llr, cap, with_clocks=False)
        summary['cap' if not result.synd_ok else 'stop'] += 1
        summary['crc_fail'] += 0 if result.crc_ok else 1
        lines.append('case %d %d %d %d %d %d' % (number, index, cap, result.iterations,
                                                 int(result.synd_ok), int(result.crc_ok)))
        for word, value in enumerate(ldpc.llr_words(llr)):
            lines.append('llr %d %096x' % (word, value))
        for word, value in enumerate(result.words()):
            lines.append('hd %d %096x' % (word, value))
        lines.append('endcase')
    with open(os.path.join(out, 'cases.txt'), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    return len(cases), summary, stalls


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', default='default')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    count, summary, stalls = write(args.seed, args.out)
    print('ldpc vectors %s: %d cases, %d stopped, %d at the cap, %d CRC failures, stall code %d clocks per iteration'
          % (args.seed, count, summary['stop'], summary['cap'], summary['crc_fail'], stalls))


if __name__ == '__main__':
    main()
