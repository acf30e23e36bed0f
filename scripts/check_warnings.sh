#!/usr/bin/env bash
# Print the warnings of tool logs that no waiver matches: scripts/check_warnings.sh [WAIVERS ...] -- LOG ...
# A waiver file holds extended regular expressions, one per line, each group of lines under a
# comment that gives the reason. The exit status is 1 when a warning is left, a waiver has no
# reason or a log is missing.
set -uo pipefail
waivers=()
while [ $# -gt 0 ] && [ "$1" != -- ]; do
  waivers+=("$1")
  shift
done
shift
status=0
patterns=$(mktemp)
trap 'rm -f "$patterns"' EXIT

# WAIVERS
for file in "${waivers[@]}"; do
  awk -v file="$file" -v out="$patterns" '
    /^[ \t]*$/ { reason = 0; next }
    /^[ \t]*#/ { reason = 1; next }
    !reason { printf "%s:%d: waiver without a reason above it\n", file, NR; bad = 1 }
    { print >>out }
    END { exit bad }' "$file" || status=1
done

# LOGS
if [ $# = 0 ]; then
  echo "no log to check"
  exit 1
fi
for log in "$@"; do
  [ -f "$log" ] || { echo "missing log $log"; status=1; }
done
left=$(grep -h -E '%Warning|[Ww]arning:' "$@" 2>/dev/null |
  if [ -s "$patterns" ]; then grep -v -E -f "$patterns"; else cat; fi | sort | uniq -c | sort -rn)
if [ -n "$left" ]; then
  echo "warnings without a waiver (count, first line):"
  echo "$left"
  status=1
fi
exit $status
