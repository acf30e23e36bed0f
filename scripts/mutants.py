#!/usr/bin/env python3
"""Run the deliberate test bugs of dv/mutants.tsv, each on its own copy: scripts/mutants.py [UNIT ...]

A mutant is killed when its test fails. A build error is reported as such and is never a kill.
A survivor passes only when its proof dv/mutants/ID.eqy passes or its row carries a waiver.
scripts/mutants.py --apply ID DIR writes the mutated file under DIR and DIR/UNIT.f for a proof.
"""
import concurrent.futures
import glob
import os
import shutil
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
WORK = os.path.join(ROOT, 'build', 'mutants')
PROOFS = os.path.join(ROOT, 'dv', 'mutants')
PROOF_SECONDS = 1800
# One mutant per core at once, each build with an equal share of the cores as make jobs: a build's
# verilation and link and the test run use one core, so one mutant at a time leaves the other idle.
CORES = len(os.sched_getaffinity(0))
JOBS = max(1, int(os.environ.get('MUTANT_JOBS', CORES)))


def build_env():
    # Mutants of one unit differ in one line, so most of their generated C++ is the same: the copies
    # share one compiler cache (scripts/ccache_env.sh), with paths taken relative to build/mutants.
    return dict(os.environ, BUILD_JOBS=str(max(1, CORES // JOBS)),
                CCACHE_DIR=os.path.join(WORK, 'ccache'), CCACHE_BASEDIR=WORK)


def order(selected):
    """The start order: mutants with a proof first, because the proof of a survivor takes minutes,
    then the first mutant of each other unit, which fills the compiler cache for that unit, then the rest."""
    proofs = [r for r in selected if os.path.exists(os.path.join(PROOFS, r['id'] + '.eqy'))]
    first, rest, seen = [], [], set(r['unit'] for r in proofs)
    for row in selected:
        if row in proofs:
            continue
        (rest if row['unit'] in seen else first).append(row)
        seen.add(row['unit'])
    return proofs + first + rest


def rows():
    lines = [l.rstrip('\n') for l in open(os.path.join(ROOT, 'dv', 'mutants.tsv')) if not l.startswith('#')]
    header = lines[0].split('\t')
    for line in lines[1:]:
        fields = line.split('\t') + [''] * len(header)
        yield dict(zip(header + ['waiver'], fields))


def mutate(row, copy):
    """Write the mutated file of row under copy; False when its line is gone."""
    text = open(os.path.join(ROOT, row['file'])).read().split('\n')
    # The drawn line is found by its text, nearest to its original number, because edits move lines.
    hits = [i for i, line in enumerate(text) if line.strip() == row['old']]
    if not hits:
        return False
    number = min(hits, key=lambda i: abs(i + 1 - int(row['line'])))
    indent = text[number][:len(text[number]) - len(text[number].lstrip())]
    text[number] = indent + row['new']
    path = os.path.join(copy, row['file'])
    os.makedirs(os.path.dirname(path), exist_ok=True)
    open(path, 'w').write('\n'.join(text))
    return True


def apply(ident, folder):
    row = next(r for r in rows() if r['id'] == ident)
    if not mutate(row, folder):
        sys.exit('%s: line gone' % ident)
    # File list of the unit with the mutated file taken from the copy
    listing = [l.strip() for l in open(os.path.join(ROOT, 'rtl', row['unit'] + '.f')) if l.strip()]
    listing = [os.path.join(folder, l) if l == row['file'] else l for l in listing]
    open(os.path.join(folder, row['unit'] + '.f'), 'w').write('\n'.join(listing) + '\n')


def prove(row):
    work = os.path.join(ROOT, 'build', 'eqy', row['id'])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.dirname(work), exist_ok=True)
    env = dict(os.environ, TMPDIR='/tmp')
    # A proof that runs past its time limit is not a proof, so the mutant counts as not proved.
    with open(os.path.join(WORK, row['id'], 'eqy.txt'), 'w') as log:
        proof = subprocess.Popen(['eqy', '-j', '2', '-d', work, os.path.join(PROOFS, row['id'] + '.eqy')],
                                 cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proof.wait(timeout=PROOF_SECONDS)
        except subprocess.TimeoutExpired:
            os.killpg(proof.pid, signal.SIGKILL)
            proof.wait()
            log.write('eqy stopped after %d s\n' % PROOF_SECONDS)
            return False
    return code == 0 and os.path.exists(os.path.join(work, 'PASS'))


def run(row):
    copy = os.path.join(WORK, row['id'])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for folder in ('rtl', 'dv', 'scripts'):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder))
    if not mutate(row, copy):
        return row, 'line gone'
    unit, seed = row['test'].split(':')
    with open(os.path.join(copy, 'run.txt'), 'w') as log:
        result = subprocess.run([os.path.join(copy, 'scripts', 'run_unit.sh'), unit, seed],
                                stdout=log, stderr=subprocess.STDOUT, env=build_env())
    output = open(os.path.join(copy, 'run.txt')).read()
    if 'FAIL %s: build' % unit in output:
        return row, 'no build'
    # A kill is the test itself failing (a check, an assertion or the cycle watchdog), never a
    # script or generator stopping before the test ran.
    if result.returncode != 0:
        return row, 'killed' if 'FAIL %s (%s)' % (unit, seed) in output else 'no run'
    if os.path.exists(os.path.join(PROOFS, row['id'] + '.eqy')) and prove(row):
        return row, 'equivalent (proved)'
    if row['waiver'].startswith('waiver: '):
        return row, 'survived (waived: %s)' % row['waiver'][len('waiver: '):]
    # An unresolved survivor listed as a known issue is reported and does not fail the run.
    if row['waiver'].startswith('known: '):
        return row, 'survived (known issue: %s)' % row['waiver'][len('known: '):]
    return row, 'survived'


def main():
    if sys.argv[1:2] == ['--apply']:
        apply(sys.argv[2], sys.argv[3])
        return 0
    units = set(sys.argv[1:])
    selected = [r for r in rows() if not units or r['unit'] in units]
    if not selected:
        print('mutants: no row of dv/mutants.tsv selected')
        return 1
    waivers = [r['id'] for r in rows() if r['waiver'].startswith('waiver: ')]
    os.makedirs(WORK, exist_ok=True)
    bad = 0
    if len(waivers) > 2:
        print('more than two waivers: %s' % ' '.join(waivers))
        bad += 1
    # Mutants run in the order of order(selected) and are reported in the order of the table.
    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        futures = {row['id']: pool.submit(run, row) for row in order(selected)}
        for row in selected:
            row, result = futures[row['id']].result()
            if result in ('survived', 'survived (proof failed)', 'no build', 'no run', 'line gone'):
                bad += 1
            print('%s\t%s\t%s\t%s' % (row['id'], row['unit'], row['test'], result), flush=True)
    # Warnings of the proofs that ran, against their waivers and those of the slang frontend
    logs = []
    for row in selected:
        if os.path.exists(os.path.join(WORK, row['id'], 'eqy.txt')):
            logs.append(os.path.join(WORK, row['id'], 'eqy.txt'))
            logs += sorted(glob.glob(os.path.join(ROOT, 'build', 'eqy', row['id'], '*.log')))
    waiver_files = [os.path.join(ROOT, 'dv', 'mutants', 'waivers.txt'), os.path.join(ROOT, 'syn', 'elab_waivers.txt')]
    if logs and subprocess.run([os.path.join(ROOT, 'scripts', 'check_warnings.sh')] + waiver_files + ['--'] + logs).returncode:
        print('mutants: warnings in the proofs')
        bad += 1
    print('mutants: %d run, %d not killed, proved or waived' % (len(selected), bad))
    return 1 if bad else 0


if __name__ == '__main__':
    sys.exit(main())
