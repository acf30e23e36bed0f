#!/usr/bin/env python3
"""Write the default LDPC base matrices to dv/tests/cases/ldpc_codes.txt."""
import argparse
import os

import numpy as np

Z = 64
SEED = 20261220
MTX_DEPTH = 4096
MTX_OFFSET_LSB = 6
MTX_COL_LSB = 8
MTX_EOL_BIT = 15
DIR_LAYERS_LSB = 12
DIR_COLS_LSB = 19
DIR_KCOLS_LSB = 26

# Decoder timing, in clocks, as described in the datapath note.
ISSUE_TO_CHECK_WRITE = 3   # last read of a layer to its check RAM write
CHECK_WRITE_TO_REPLAY = 1  # check RAM write to the first replay read
REPLAY_TO_WRITE = 2        # replay read of an edge to its posterior write
DECISION_LATENCY = 3       # last read of a pass to the stop decision
LOAD_LATENCY = 4           # dispatch to first issue, beyond one clock per word
LAYER_FIFO_DEPTH = 64      # the issue would wait beyond this, which the model leaves out
WRITEBACK_LATENCY = 3      # decision to the grant of a word whose last column is read next

# name, columns, information columns, information column degrees, min-sum offset of every layer
# The offset is in LLR steps (a quarter of a natural-log unit). Rate 1/3 decodes near 0 dB Es/N0 with
# check degree 5 and needs 2; the other rates lose more with 2 than with 1 (datapath note).
CODES = [
    ('n1536_r1_3', 24, 8, [8, 8, 6, 6, 4, 4, 4, 4], 2),
    ('n1536_r1_2', 24, 12, [6, 6, 6, 4] + [3] * 8, 1),
    ('n1536_r2_3', 24, 16, [4] * 4 + [3] * 12, 1),
    ('n1536_r3_4', 24, 18, [4, 4] + [3] * 16, 1),
    ('n1536_r5_6', 24, 20, [3] * 20, 1),
    ('n6144_r1_3', 96, 32, [8] * 8 + [6] * 8 + [5] * 16, 2),
    ('n6144_r1_2', 96, 48, [6] * 12 + [4] * 4 + [3] * 32, 1),
    ('n6144_r2_3', 96, 64, [4] * 16 + [3] * 48, 1),
    ('n6144_r3_4', 96, 72, [4] * 8 + [3] * 64, 1),
    ('n6144_r5_6', 96, 80, [3] * 80, 1),
]


# CONSTRUCTION

def parity_part(kcols, layers):
    """Dual-diagonal parity columns: a weight-3 column, then the staircase."""
    entries = {}
    middle = layers // 2
    entries[kcols] = {0: 1, middle: 0, layers - 1: 1}
    for j in range(1, layers):
        entries[kcols + j] = {j - 1: 0, j: 0}
    return entries


def makes_four_cycle(entries, column_rows, row, shift):
    """True if (row, shift) in the new column closes a 4-cycle with a placed column."""
    for other_row, other_shift in column_rows.items():
        difference = (shift - other_shift) % Z
        for rows in entries.values():
            if row in rows and other_row in rows:
                if (rows[row] - rows[other_row]) % Z == difference:
                    return True
    return False


def choose_rows(degree, row_degree, layers, rng):
    chosen = []
    for _ in range(degree):
        best = None
        for row in rng.permutation(layers):
            if row in chosen:
                continue
            adjacent = sum(1 for r in chosen if (r - row) % layers in (1, layers - 1))
            cost = (row_degree[row] * 4 + adjacent * 3, rng.random())
            if best is None or cost < best[0]:
                best = (cost, row)
        chosen.append(int(best[1]))
        row_degree[best[1]] += 1
    return sorted(chosen)


def build(cols, kcols, degrees, rng):
    layers = cols - kcols
    entries = parity_part(kcols, layers)
    row_degree = np.zeros(layers, dtype=int)
    for rows in entries.values():
        for row in rows:
            row_degree[row] += 1
    for column in sorted(range(kcols), key=lambda c: -degrees[c]):
        for attempt in range(200):
            saved = row_degree.copy()
            rows = choose_rows(degrees[column], row_degree, layers, rng)
            column_rows = {}
            for row in rows:
                allowed = [s for s in range(Z)
                           if not makes_four_cycle(entries, column_rows, row, s)]
                if not allowed:
                    break
                column_rows[row] = int(rng.choice(allowed))
            if len(column_rows) == len(rows):
                entries[column] = column_rows
                break
            row_degree = saved
        else:
            raise RuntimeError('no 4-cycle-free placement for column %d' % column)
    return [[(c, entries[c][row]) for c in sorted(entries) if row in entries[c]]
            for row in range(layers)]


def has_four_cycle(layer_list):
    rows_of = {}
    for row, layer in enumerate(layer_list):
        for column, shift in layer:
            rows_of.setdefault(column, {})[row] = shift
    seen = set()
    for rows in rows_of.values():
        keys = sorted(rows)
        for i in range(len(keys)):
            for j in range(i + 1, len(keys)):
                key = (keys[i], keys[j], (rows[keys[i]] - rows[keys[j]]) % Z)
                if key in seen:
                    return True
                seen.add(key)
    return False


# PIPELINE TIMING

def simulate(layer_list, passes, update_passes=None, start=0):
    """Clock of every issue of every pass, for the pipeline of the datapath note.

    Returns (issue clocks per pass, clock of the last read of the final pass).
    A pass is an update pass when its number (from 1) is in update_passes.
    """
    if update_passes is None:
        update_passes = set(range(1, passes + 1))
    order = []
    for p in range(1, passes + 1):
        for layer, entries in enumerate(layer_list):
            for position, (column, _) in enumerate(entries):
                order.append((p, layer, position, column, position == len(entries) - 1))
    clear_at = {}          # column -> first clock at which it may be read again
    pending = set()
    replay_queue = []      # (ready clock, [columns])
    replay_busy_until = start
    layer_columns = []
    issues = [[] for _ in range(passes)]
    queued = 0             # layer FIFO entries issued and not yet replayed
    t = start
    index = 0
    while index < len(order):
        p, layer, position, column, last = order[index]
        issued = False
        if column in pending and clear_at.get(column, None) is not None and clear_at[column] <= t:
            pending.discard(column)
        if column not in pending:
            issued = True
            issues[p - 1].append(t)
            index += 1
            if p in update_passes:
                queued += 1
                assert queued <= LAYER_FIFO_DEPTH, 'layer FIFO would fill'
                pending.add(column)
                clear_at[column] = None
                layer_columns.append(column)
                if last:
                    replay_queue.append((t + ISSUE_TO_CHECK_WRITE + CHECK_WRITE_TO_REPLAY,
                                         layer_columns))
                    layer_columns = []
        # replay start, yielding the check RAM read port to a first read of a layer
        first_read = issued and position == 0
        if replay_queue and replay_queue[0][0] <= t and replay_busy_until <= t and not first_read:
            _, columns = replay_queue.pop(0)
            for j, c in enumerate(columns):
                clear_at[c] = t + j + REPLAY_TO_WRITE + 1
            replay_busy_until = t + len(columns)
            queued -= len(columns)
        t += 1
    return issues, issues[-1][-1]


def clocks_per_iteration(layer_list):
    issues, _ = simulate(layer_list, 5)
    starts = [pass_issues[0] for pass_issues in issues]
    spans = [starts[i + 1] - starts[i] for i in range(len(starts) - 1)]
    assert spans[1] == spans[2] == spans[3], spans
    return spans[2]


def stall_clocks(layer_list):
    edges = sum(len(layer) for layer in layer_list)
    return clocks_per_iteration(layer_list) - edges


def decode_clocks(layer_list, cols, kcols, iterations, cap):
    """Clocks from dispatch to the last write-back, with every request granted at once."""
    first = cols + LOAD_LATENCY
    if iterations < cap:
        passes = iterations + 1
        update = set(range(1, passes + 1))
    else:
        passes = cap + 1
        update = set(range(1, cap + 1))
    _, last_read = simulate(layer_list, passes, update, start=first)
    decision = last_read + DECISION_LATENCY
    last_grant = decision + WRITEBACK_LATENCY + kcols - 1
    if kcols % 6 == 1:
        last_grant += 1  # a one-column last word waits for the grant of the word before
    return last_grant + 1


def cap_overhead(layer_list, cols, kcols):
    """Clocks of a codeword at the cap beyond cap x C(v), the same for every cap from 2."""
    per_iteration = clocks_per_iteration(layer_list)
    values = {decode_clocks(layer_list, cols, kcols, cap, cap) - cap * per_iteration
              for cap in (2, 3, 5, 8)}
    assert len(values) == 1, values
    return values.pop()


# ORDERING

def order_layers(layer_list, rng, rounds):
    """Reorder each layer's edges to cut read-after-write stalls."""
    layers = [list(layer) for layer in layer_list]
    count = len(layers)
    for layer in range(count):
        previous = {c for c, _ in layers[(layer - 1) % count]}
        following = {c for c, _ in layers[(layer + 1) % count]}

        def rank(entry):
            column = entry[0]
            return (column in previous) - (column in following)
        layers[layer].sort(key=rank)
    best = clocks_per_iteration(layers)
    for _ in range(rounds):
        layer = int(rng.integers(count))
        if len(layers[layer]) < 2:
            continue
        i, j = rng.choice(len(layers[layer]), size=2, replace=False)
        layers[layer][i], layers[layer][j] = layers[layer][j], layers[layer][i]
        cost = clocks_per_iteration(layers)
        if cost <= best:
            best = cost
        else:
            layers[layer][i], layers[layer][j] = layers[layer][j], layers[layer][i]
    return layers


# OUTPUT

def matrix_words(layer_list, beta):
    """Every word carries the code's offset minus 1; the decoder reads it from each layer's last word."""
    words = []
    for layer in layer_list:
        for position, (column, shift) in enumerate(layer):
            eol = 1 if position == len(layer) - 1 else 0
            words.append((eol << MTX_EOL_BIT) | (column << MTX_COL_LSB) | ((beta - 1) << MTX_OFFSET_LSB) | shift)
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), '..'))
    parser.add_argument('--out', default=os.path.join(root, 'dv', 'tests', 'cases', 'ldpc_codes.txt'))
    parser.add_argument('--rounds', type=int, default=1500)
    args = parser.parse_args()

    lines = ['# generated by scripts/gen_codes.py, do not edit']
    image = [0] * MTX_DEPTH
    base = 0
    summary = []
    for index, (name, cols, kcols, degrees, beta) in enumerate(CODES):
        assert 1 <= beta <= 4
        layer_list = build(cols, kcols, degrees, np.random.default_rng([SEED, index]))
        assert not has_four_cycle(layer_list)
        layer_list = order_layers(layer_list, np.random.default_rng([SEED, index, 1]), args.rounds)
        assert not has_four_cycle(layer_list)
        words = matrix_words(layer_list, beta)
        edges = len(words)
        layers = len(layer_list)
        entry = (kcols << DIR_KCOLS_LSB) | (cols << DIR_COLS_LSB) | (layers << DIR_LAYERS_LSB) | base
        per_iteration = clocks_per_iteration(layer_list)
        overhead = cap_overhead(layer_list, cols, kcols)
        lines.append('code %d %s cols %d kcols %d layers %d base %d edges %d dir 0x%09x clocks %d overhead %d beta %d'
                     % (index, name, cols, kcols, layers, base, edges, entry, per_iteration, overhead, beta))
        for layer, entries in enumerate(layer_list):
            lines.append('layer %d %s' % (layer, ' '.join('%d:%d' % e for e in entries)))
        image[base:base + edges] = words
        summary.append((name, layers, edges, per_iteration, overhead))
        base += edges
    assert base <= MTX_DEPTH
    for address in range(0, base, 16):
        chunk = image[address:min(address + 16, base)]
        lines.append('matrix %d %s' % (address, ' '.join('%04x' % w for w in chunk)))
    lines.append('end')
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    for name, layers, edges, per_iteration, overhead in summary:
        print('%-12s layers %3d edges %4d C %4d A %4d' % (name, layers, edges, per_iteration, overhead))


if __name__ == '__main__':
    main()
