#!/usr/bin/env bash
# Report RTL lines, branches and cover points from the coverage data of the last make test, which
# collects it by default; the test list runs again with counters when that data is missing or stale.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/coverage

# SOURCE DIGEST
digest() {
  find rtl dv scripts Makefile -type f -not -name '*.pyc' | LC_ALL=C sort | xargs cat | md5sum | cut -d" " -f1
}
if [ "${1:-}" = --digest ]; then
  digest
  exit 0
fi

# RUN
start=$(date +%s)
if [ "$(cat "$out/digest.txt" 2>/dev/null)" = "$(digest)" ]; then
  echo "coverage: data of the last make test, sources unchanged since"
else
  echo "coverage: no data of the current sources, running the test list with counters"
  COVERAGE=1 scripts/run_tests.sh >build/coverage_tests.txt 2>&1
fi

# Every unit and top-level run of the list, with the data file its log names.
: >"$out/runs.txt"
while read -r index kind name seed rest; do
  case $kind in unit | top) ;; *) continue ;; esac
  read -r result _ < <(cat "build/results/$index.result" 2>/dev/null || echo fail)
  data=$(sed -n 's/^coverage data: //p' "build/results/$index.log" 2>/dev/null | tail -1)
  echo "$kind $name $seed $result ${data:--}" >>"$out/runs.txt"
done < <(grep -v -E '^\s*(#|$)' dv/tests.txt | nl -ba -w4 -s' ')

# MERGE
mapfile -t data < <(awk '$5 != "-" { print $5 }' "$out/runs.txt" | sort -u | while read -r f; do [ -f "$f" ] && echo "$f"; done)
if [ ${#data[@]} = 0 ]; then
  echo "FAIL coverage: no run wrote coverage data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 ||
  { cat "$out/merge.log"; echo "FAIL coverage: merge"; exit 1; }
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" >"$out/annotate.log" 2>&1
warnings=0
scripts/check_warnings.sh -- "$out/merge.log" "$out/annotate.log" || warnings=1

# REPORT
COVERAGE_SECONDS=$(($(date +%s) - start)) python3 - "$out" <<'EOF'
import collections
import os
import re
import sys

THRESHOLD = 90.0
out = sys.argv[1]
rtl_files = [line.strip() for line in open('rtl/dbd_top.f') if line.strip()]
cover_file = 'dv/checkers/dbd_top_cover.sv'
# the unit checkers carry cover points too, and a hole there fails as one of the test plan does
unit_cover_files = sorted(os.path.join('dv/checkers', name) for name in os.listdir('dv/checkers')
                          if name.endswith('_sva.sv'))
errors = []


def unit_of(path):
    parts = path.split('/')
    return parts[1] if len(parts) > 2 else 'top'


def line_set(own, spans):
    lines = {own}
    for span in filter(None, spans.split(',')):
        first, _, last = span.partition('-')
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# POINTS
# Instances and runs are summed per source location, so a line counts once however often it is built.
points = collections.defaultdict(lambda: [0, set()])
for raw in open(os.path.join(out, 'merged.dat'), encoding='latin-1'):
    if not raw.startswith("C '"):
        continue
    body, count = raw.rstrip('\n').rsplit("' ", 1)
    fields = dict(item.split('\x02', 1) for item in body[3:].split('\x01') if '\x02' in item)
    key = (fields.get('f', ''), int(fields.get('l', 0)), fields.get('n', ''), fields.get('t', ''),
           fields.get('o', ''))
    points[key][0] += int(count)
    points[key][1] |= line_set(key[1], fields.get('S', ''))

rtl_points = {k: v for k, v in points.items() if k[0] in rtl_files and k[3] in ('line', 'branch')}
source = {}
for path in rtl_files:
    with open(path, encoding='utf-8', errors='replace') as handle:
        source[path] = handle.read().split('\n')


def text(path, line):
    lines = source.get(path, [])
    return lines[line - 1].strip() if 0 < line <= len(lines) else ''


def is_branch(key):
    return key[3] == 'branch' or key[4] != 'block'


# EXCLUSIONS
waived = collections.defaultdict(set)
waivers = []
for number, raw in enumerate(open('dv/coverage_waivers.txt'), 1):
    entry = raw.strip()
    if not entry or entry.startswith('#'):
        continue
    match = re.match(r'(\S+)\s+(/.*?/|\d+(?:-\d+)?)(?:\s+(.*))?$', entry)
    if not match:
        errors.append('waiver line %d is not "file lines reason"' % number)
        continue
    path, where, reason = match.group(1), match.group(2), (match.group(3) or '').strip()
    if not reason:
        errors.append('waiver line %d (%s %s) has no reason' % (number, path, where))
    if path not in source:
        errors.append('waiver line %d names %s, which is not in rtl/dbd_top.f' % (number, path))
        continue
    if where.startswith('/'):
        pattern = re.compile(where[1:-1])
        lines = {i for i, body in enumerate(source[path], 1) if pattern.search(body)}
    else:
        first, _, last = where.partition('-')
        lines = set(range(int(first), int(last or first) + 1))
    matched = {k for k in rtl_points if k[0] == path and (rtl_points[k][1] & lines)}
    if not matched:
        errors.append('waiver line %d (%s %s) matches no coverage point' % (number, path, where))
    waived[path] |= lines
    waivers.append((path, where, reason, len(matched)))

# LINES AND BRANCHES
coverable = collections.defaultdict(set)
hit = collections.defaultdict(set)
branches = collections.defaultdict(list)
for key, (count, lines) in rtl_points.items():
    path = key[0]
    lines = lines - waived[path]
    coverable[path] |= lines
    if count:
        hit[path] |= lines
    if is_branch(key) and key[1] not in waived[path]:
        branches[path].append((key, count))

units = collections.OrderedDict()
for path in rtl_files:
    unit = units.setdefault(unit_of(path), [0, 0, 0, 0])
    unit[0] += len(hit[path])
    unit[1] += len(coverable[path])
    unit[2] += sum(1 for _, count in branches[path] if count)
    unit[3] += len(branches[path])


def percent(part, whole):
    return 100.0 * part / whole if whole else 100.0


total = [sum(u[i] for u in units.values()) for i in range(4)]
line_total = percent(total[0], total[1])
branch_total = percent(total[2], total[3])
# no counter on the RTL means the data is not of these sources, not that everything is covered
if not total[1] or not total[3]:
    errors.append('the data holds no line or branch counter of rtl/dbd_top.f (%d lines, %d branches)'
                  % (total[1], total[3]))
if line_total < THRESHOLD:
    errors.append('line coverage %.1f%% is under %.0f%%' % (line_total, THRESHOLD))
if branch_total < THRESHOLD:
    errors.append('branch coverage %.1f%% is under %.0f%%' % (branch_total, THRESHOLD))

# COVER POINTS
# Every cover property of a file must carry a label on the line before it, or the count below misses it.
def cover_labels(path):
    text = open(path).read()
    found = re.findall(r'^\s*(\w+)\s*:\s*\n\s*cover property', text, re.M)
    properties = len(re.findall(r'\bcover property\b', text))
    if properties != len(found):
        errors.append('%s: %d cover properties, %d of them labelled' % (path, properties, len(found)))
    return found


labels = cover_labels(cover_file)
if not labels:
    errors.append('no cover point found in %s' % cover_file)
unit_labels = [(path, name) for path in unit_cover_files for name in cover_labels(path)]
cover_hits = collections.Counter()
unit_hits = collections.Counter()
for key, (count, _) in points.items():
    if key[0] == cover_file and key[3] == 'user':
        cover_hits[key[4]] += count
    elif key[0] in unit_cover_files and key[3] == 'user':
        unit_hits[key[0], key[4]] += count
# A hole listed in dv/cover_holes.txt is a known issue with its reason; any other hole fails.
known = {}
for raw in open('dv/cover_holes.txt'):
    if raw.strip() and not raw.startswith('#'):
        name, _, reason = raw.strip().partition(' ')
        if not reason.strip():
            errors.append('cover hole %s is listed without a reason' % name)
        known[name] = reason.strip()
holes = [name for name in labels if cover_hits[name] == 0]
unknown = [name for name in holes if name not in known]
if unknown:
    errors.append('%d of %d cover points have no hit and are not known issues' % (len(unknown), len(labels)))
# unit checker points are listed in dv/cover_holes.txt as file:label
unit_holes = ['%s:%s' % item for item in unit_labels if unit_hits[item] == 0]
unit_unknown = [name for name in unit_holes if name not in known]
if unit_unknown:
    errors.append('%d of %d unit checker cover points have no hit and are not known issues'
                  % (len(unit_unknown), len(unit_labels)))
stale = sorted(set(known) - set(labels) - {'%s:%s' % item for item in unit_labels})
if stale:
    errors.append('dv/cover_holes.txt names %s, which is no cover point' % ', '.join(stale))

# RUNS
runs = [line.split() for line in open(os.path.join(out, 'runs.txt'))]
failed = [' '.join(r[:3]) for r in runs if r[3] != 'pass']
no_data = [' '.join(r[:3]) for r in runs if r[4] == '-' or not os.path.exists(r[4])]
if no_data:
    errors.append('%d runs wrote no coverage data' % len(no_data))

# REPORT
report = []
add = report.append
add('RTL coverage from make coverage (scripts/coverage.sh), Verilator --coverage-line --coverage-user')
add('Runs: %d, failed: %d, without coverage data: %d, %d s' % (
    len(runs), len(failed), len(no_data), int(os.environ.get('COVERAGE_SECONDS', '0'))))
for name in failed:
    add('  failed (its data is still merged): ' + name)
for name in no_data:
    add('  no coverage data: ' + name)
add('')
add('Lines are source lines of rtl/ inside procedural blocks, if and case arms and ?: operands,')
add('hit when any counter on them is nonzero. Branches are the arms of every if (an absent else counts),')
add('every case item and both operands of every ?: in rtl/. Continuous assignments carry no line counter.')
add('')
add('%-8s %20s %20s' % ('unit', 'lines', 'branches'))
for name, (lh, lt, bh, bt) in units.items():
    if lt or bt:
        add('%-8s %8d/%-6d %5.1f%% %8d/%-6d %5.1f%%' % (name, lh, lt, percent(lh, lt), bh, bt,
                                                      percent(bh, bt)))
add('%-8s %8d/%-6d %5.1f%% %8d/%-6d %5.1f%%' % ('total', total[0], total[1], line_total, total[2],
                                              total[3], branch_total))
empty = [p for p in rtl_files if not coverable[p] and not waived[p]]
if empty:
    add('Files without a coverage point (no procedural code, or built by no run): ' + ', '.join(empty))
add('')
add('Exclusions (dv/coverage_waivers.txt)')
for path, where, reason, matched in waivers:
    add('  %s %s: %s (%d points)' % (path, where, reason or 'NO REASON', matched))
if not waivers:
    add('  none')
add('')
add('Cover points (%s)' % cover_file)
for name in labels:
    mark = ''
    if cover_hits[name] == 0:
        mark = '  HOLE (known issue: %s)' % known[name] if name in known else '  HOLE'
    add('  %-36s %10d%s' % (name, cover_hits[name], mark))
add('')
add('Unit checker cover points (dv/checkers/*_sva.sv)')
for path, name in unit_labels:
    label = '%s:%s' % (path, name)
    mark = ''
    if unit_hits[path, name] == 0:
        mark = '  HOLE (known issue: %s)' % known[label] if label in known else '  HOLE'
    add('  %-56s %10d%s' % (label, unit_hits[path, name], mark))
add('')
add('Holes by unit: missed line runs, largest first, then missed branches')
for name in units:
    runs_missed = []
    missed_branches = []
    for path in rtl_files:
        if unit_of(path) != name:
            continue
        current = []
        for line in sorted(coverable[path]) + [None]:
            if line is not None and line not in hit[path]:
                current.append(line)
                continue
            if current:
                runs_missed.append((len(current), path, current[0], current[-1]))
            current = []
        for key, count in sorted(branches[path]):
            if not count:
                missed_branches.append('%s:%d %s  %s' % (path, key[1], key[4], text(path, key[1])))
    if not runs_missed and not missed_branches:
        continue
    add('[%s]' % name)
    for size, path, first, last in sorted(runs_missed, key=lambda r: (-r[0], r[1], r[2])):
        add('  %s:%d-%d  %d lines  %s' % (path, first, last, size, text(path, first)))
    for entry in missed_branches:
        add('  branch ' + entry)

add('')
add('RESULT: ' + ('FAIL ' + '; '.join(errors) if errors else 'PASS'))
with open(os.path.join(out, 'report.txt'), 'w') as handle:
    handle.write('\n'.join(report) + '\n')
print('\n'.join(report[:report.index('Holes by unit: missed line runs, largest first, then missed branches')]))
print(report[-1])
sys.exit(1 if errors else 0)
EOF
report=$?
[ $warnings = 0 ] || { echo "FAIL coverage: warnings"; exit 1; }
exit $report
