#!/usr/bin/env bash
# Digest of the RTL that a netlist is made from: scripts/sources_digest.sh FILE_LIST
# The files of the list and every include file reached from them, through nested includes.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
[ -s "$1" ] || { echo "FAIL sources_digest: no file list $1" >&2; exit 1; }
files=$(grep -v '^ *#' "$1")
list=($files)
seen=" "
pending=($files)
while [ ${#pending[@]} -gt 0 ]; do
  next=()
  for name in $(grep -ho '^ *`include "[^"]*"' "${pending[@]}" | sed 's/.*"\(.*\)"/\1/' | sort -u); do
    case $seen in *" $name "*) continue ;; esac
    seen+="$name "
    list+=("rtl/include/$name")
    next+=("rtl/include/$name")
  done
  pending=("${next[@]}")
done
cat "${list[@]}" | md5sum | cut -d" " -f1
