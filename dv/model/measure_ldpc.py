#!/usr/bin/env python3
import argparse
import hashlib
import json
import multiprocessing
import os
import sys
import time
import traceback

for variable in ('OMP_NUM_THREADS', 'OPENBLAS_NUM_THREADS', 'MKL_NUM_THREADS'):
    os.environ.setdefault(variable, '1')

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import ldpc_loss  # noqa: E402
from dbd_model import codes  # noqa: E402

LIMIT_DB = 0.25
BUILD = os.path.join(HERE, '..', '..', 'build', 'model')
SOURCES = ['ldpc_loss.py'] + ['dbd_model/%s.py' % name
                              for name in ('bp', 'codes', 'crc', 'dmp', 'encoder', 'gen', 'ldpc')]


# RESULT CACHE

def result_key(code, decoder, seed, cap):
    """Hash of everything a crossing depends on, so --reuse never takes a stale result."""
    digest = hashlib.sha256()
    betas = code.betas if decoder == 'fixed' else None
    digest.update(json.dumps(dict(ldpc_loss.SETTINGS, code=code.name, layers=code.layers, kcols=code.kcols,
                                  betas=betas, decoder=decoder, seed=seed, cap=cap), sort_keys=True).encode())
    for name in SOURCES:
        with open(os.path.join(HERE, name), 'rb') as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def cache_path(code_name, decoder):
    return os.path.join(BUILD, 'ldpc_loss', '%s_%s.json' % (code_name, decoder))


def cached(code, decoder, seed, cap):
    try:
        with open(cache_path(code.name, decoder)) as handle:
            result = json.load(handle)
    except (OSError, ValueError):
        return None
    return result if result.get('key') == result_key(code, decoder, seed, cap) else None


# WORKER

def measure(task):
    code_name, decoder, seed, cap = task
    code = codes.by_name(codes.load(), code_name)

    def report(line):
        print(line, flush=True)

    try:
        result = ldpc_loss.Search(code, decoder, seed, cap, report).crossing()
    except ldpc_loss.SearchError as error:
        result = dict(code=code_name, decoder=decoder, error=str(error))
    except Exception:
        result = dict(code=code_name, decoder=decoder, error=traceback.format_exc())
    result['key'] = result_key(code, decoder, seed, cap)
    os.makedirs(os.path.dirname(cache_path(code_name, decoder)), exist_ok=True)
    with open(cache_path(code_name, decoder), 'w') as handle:
        json.dump(result, handle, indent=1)
    return result


# TABLE

def counts_text(result):
    if 'bracket' not in result:
        return ''
    return ', '.join('%s/%s at %.2f' % (format(frames, ','), format(errors, ','), esno)
                     for esno, frames, errors in result['bracket'])


def esno_text(result):
    return '%.2f' % result['esno_db'] if 'esno_db' in result else 'no crossing'


def table(code_list, results):
    lines = ['| Code | Es/N0 fixed (dB) | Es/N0 float (dB) | Loss (dB) | Fixed point, frames/errors at Es/N0 (dB) '
             '| Float BP, frames/errors at Es/N0 (dB) |',
             '|---|---|---|---|---|---|']
    failures = []
    for code in code_list:
        fixed, floating = results[code.name, 'fixed'], results[code.name, 'float']
        errors = [result['error'] for result in (fixed, floating) if 'error' in result]
        if errors:
            failures.extend(errors)
            loss = 'not measured'
        else:
            value = fixed['esno_db'] - floating['esno_db']
            # a loss that is not a number is not under the limit
            if not value <= LIMIT_DB:
                failures.append('%s loses %.2f dB, more than %.2f dB' % (code.name, value, LIMIT_DB))
            loss = '%.2f' % value
        lines.append('| %s | %s | %s | %s | %s | %s |' % (code.name, esno_text(fixed), esno_text(floating), loss,
                                                          counts_text(fixed), counts_text(floating)))
    return lines, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--cap', type=int, default=20)
    parser.add_argument('--seed', default='ldpc_loss')
    parser.add_argument('--workers', type=int, default=2)
    parser.add_argument('--codes', nargs='+', help='code names, default every code of the code file')
    parser.add_argument('--reuse', action='store_true',
                        help='take crossings from build/model/ldpc_loss whose inputs have not changed')
    parser.add_argument('--table', default=os.path.join(BUILD, 'ldpc_loss.md'))
    args = parser.parse_args()

    started = time.time()
    code_list = sorted(codes.load().values(), key=lambda code: code.index)
    if args.codes:
        unknown = set(args.codes) - {code.name for code in code_list}
        if unknown:
            print('FAIL: unknown code %s' % ', '.join(sorted(unknown)))
            return 1
        code_list = [code for code in code_list if code.name in args.codes]
    print('QPSK, AWGN, cap %d, layered offset min-sum (6-bit LLR) against layered float BP, %d codes, %d workers'
          % (args.cap, len(code_list), args.workers), flush=True)

    # cached crossings, then the rest, longest first
    results = {}
    tasks = []
    for code in code_list:
        for decoder in ldpc_loss.DECODERS:
            result = cached(code, decoder, args.seed, args.cap) if args.reuse else None
            if result is None:
                tasks.append((code.name, decoder, args.seed, args.cap))
            else:
                results[code.name, decoder] = result
                print('%-11s %-5s reused from %s' % (code.name, decoder, cache_path(code.name, decoder)))
    sizes = {code.name: code.N * len(code.layers) for code in code_list}
    tasks.sort(key=lambda task: (sizes[task[0]], task[1] == 'fixed'), reverse=True)
    with multiprocessing.get_context('fork').Pool(max(1, args.workers), maxtasksperchild=1) as pool:
        for result in pool.imap_unordered(measure, tasks):
            results[result['code'], result['decoder']] = result
            if 'error' in result:
                print('%-11s %-5s FAIL: %s' % (result['code'], result['decoder'], result['error']), flush=True)
            else:
                print('%-11s %-5s crossing %.3f dB (1 sigma %.3f dB), %d frames in %.0f s'
                      % (result['code'], result['decoder'], result['esno_db'], result['sigma_db'],
                         result['frames'], result['seconds']), flush=True)

    lines, failures = table(code_list, results)
    header = ('Es/N0 at %.0f%% block error rate, QPSK on AWGN, iteration cap %d, seed %s. Each crossing is '
              'interpolated in log BLER between the two grid points around it.'
              % (100 * ldpc_loss.TARGET_BLER, args.cap, args.seed))
    sigmas = [result['sigma_db'] for result in results.values() if 'sigma_db' in result]
    footer = ('The largest standard deviation of a crossing, from the error counts of its two points, is %.3f dB.'
              % max(sigmas) if sigmas else 'No crossing was found.')
    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    with open(args.table, 'w') as handle:
        handle.write(header + '\n\n' + '\n'.join(lines) + '\n\n' + footer + '\n')
    print('\n'.join([''] + lines + ['']))
    print('table written to %s' % os.path.relpath(args.table))
    if not code_list or len(code_list) < len(codes.load()):
        failures.append('%d of %d codes measured' % (len(code_list), len(codes.load())))
    for failure in failures:
        print('FAIL: %s' % failure)
    verdict = 'FAIL' if failures else 'PASS'
    print('%s: decoding loss of %d codes against the %.2f dB limit, %.0f s'
          % (verdict, len(code_list), LIMIT_DB, time.time() - started))
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
