import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from dbd_model import codes, crc, dmp, encoder, gen, ldpc  # noqa: E402

DECODED = 1           # n1536_r1_2, held while it decodes
OTHER = 0             # n1536_r1_3, loaded and not held
CAP = 20
ITERATIONS_MIN = 4    # the decode must run long enough for the accesses to meet its matrix reads
ESNO_DB = (1.6, 1.8, 2.0, 2.2, 2.5, 3.0)
QPSK = 0


def codeword_llr(rng, code, esno_db):
    info = rng.integers(0, 2, code.K).astype(np.uint8)
    info[-16:] = crc.crc_bits(crc.crc16(info[:-16]))
    mc = QPSK | (code.index << 2) | (1 << 16)
    return dmp.channel_llr(rng, mc, encoder.encode(code, info), esno_db)[0]


def pick_codeword(rng, code):
    """The first codeword, trying Es/N0 from low to high, that the model decodes in ITERATIONS_MIN or more
    iterations below the cap with its CRC good."""
    for esno_db in ESNO_DB:
        for _ in range(8):
            llr = codeword_llr(rng, code, esno_db)
            result = ldpc.decode(code, llr, CAP)
            if ITERATIONS_MIN <= result.iterations < CAP and result.synd_ok and result.crc_ok:
                return llr, result
    raise RuntimeError('no codeword of %s decodes in %d to %d iterations' % (code.name, ITERATIONS_MIN, CAP - 1))


def build(seed_name):
    rng = gen.rng_for('meet_ldpc/' + seed_name)
    code_dict = codes.load()
    lines = ['# written by dv/unit/meet_ldpc/vectors.py, seed %s' % seed_name]

    # codes to load: C entry base edges shape ldpc_dir, then their matrix words
    for index in (OTHER, DECODED):
        code = code_dict[index]
        shape = len(code.layers) | (code.cols << 8) | (code.kcols << 16)
        lines.append('C %x %x %x %x %x' % (index, code.base, code.edges, shape, code.directory_entry()))
        for offset, word in enumerate(code.matrix_words()):
            lines.append('W %x %x' % (code.base + offset, word))

    # the codeword in flight: R entry cap iterations syndrome crc clocks, its LLR words and hard decisions
    code = code_dict[DECODED]
    llr, result = pick_codeword(rng, code)
    lines.append('R %x %x %x %x %x %x' % (DECODED, CAP, result.iterations, int(result.synd_ok),
                                          int(result.crc_ok), result.clocks))
    lines += ['L %x %096x' % (word, value) for word, value in enumerate(ldpc.llr_words(llr))]
    lines += ['H %x %096x' % (word, value) for word, value in enumerate(result.words())]
    return lines, result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', default='default')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    lines, result = build(args.seed)
    with open(os.path.join(args.out, 'meet_ldpc.txt'), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    print('meet_ldpc vectors %s: %d lines, codeword of %d iterations in %d clocks'
          % (args.seed, len(lines), result.iterations, result.clocks))


if __name__ == '__main__':
    sys.exit(main())
