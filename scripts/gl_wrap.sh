#!/usr/bin/env bash
# Rename the netlist top to <top>_netlist and write a wrapper <top> with the RTL's vector ports:
# scripts/gl_wrap.sh NETLIST TOP OUTDIR
set -euo pipefail
netlist=$1 top=$2 out=$3
if [ ! -s "$netlist" ]; then
  echo "FAIL gl: netlist $netlist not found, run make synth first"
  exit 1
fi
mkdir -p "$out"

# A netlist with ports split into escaped single bits gets them joined back into vectors, so the
# testbenches connect to it by name as they do to the RTL. Whole vector ports pass straight through.
# Only the ports of the top module count, since a linked block netlist also holds its units.
awk -v top="$top" -v wrapper="$out/wrapper.v" '
  !renamed && $0 ~ ("^module " top " ?\\(") {
    sub("module " top " ?\\(", "module " top "_netlist (")
    renamed = 1
    inside = 1
  }
  inside && $1 == "endmodule" {
    inside = 0
  }
  !inside {
    print
    next
  }
  ($1 == "input" || $1 == "output") && $2 ~ /^\[[0-9]+:0\]$/ {
    name = $3
    sub(/;$/, "", name)
    split(substr($2, 2), range, ":")
    order[++ports] = name
    dir[name] = $1
    width[name] = range[1] + 1
    whole[name] = 1
  }
  ($1 == "input" || $1 == "output") && $NF == ";" || ($1 == "input" || $1 == "output") && $2 ~ /;$/ {
    name = $2
    sub(/;$/, "", name)
    sub(/^\\/, "", name)
    bit = -1
    if (match(name, /\[[0-9]+\]$/)) {
      bit = substr(name, RSTART + 1, RLENGTH - 2) + 0
      name = substr(name, 1, RSTART - 1)
    }
    if (!(name in dir)) {
      order[++ports] = name
      dir[name] = $1
      width[name] = 0
    }
    if (bit >= 0) {
      bits[name, bit] = 1
      if (bit + 1 > width[name]) width[name] = bit + 1
    }
  }
  { print }
  END {
    if (!renamed) {
      print "gl_wrap: no module " top " in the netlist" > "/dev/stderr"
      exit 1
    }
    printf "module %s (\n", top > wrapper
    for (p = 1; p <= ports; p++) printf "    %s%s\n", order[p], p < ports ? "," : "" > wrapper
    printf ");\n\n" > wrapper
    for (p = 1; p <= ports; p++) {
      n = order[p]
      if (width[n] > 0) printf "  %s wire [%d:0] %s;\n", dir[n], width[n] - 1, n > wrapper
      else printf "  %s wire %s;\n", dir[n], n > wrapper
    }
    printf "\n  %s_netlist u_netlist (\n", top > wrapper
    first = 1
    for (p = 1; p <= ports; p++) {
      n = order[p]
      if (width[n] == 0 || (n in whole)) {
        printf "%s      .%s(%s)", first ? "" : ",\n", n, n > wrapper
        first = 0
        continue
      }
      if (width[n] == 0) {
        printf "%s      .%s(%s)", first ? "" : ",\n", n, n > wrapper
        first = 0
      }
      for (b = 0; b < width[n]; b++) {
        if (!((n, b) in bits)) continue
        printf "%s      .\\%s[%d] (%s[%d])", first ? "" : ",\n", n, b, n, b > wrapper
        first = 0
      }
    }
    printf "\n  );\n\nendmodule\n" > wrapper
  }
' "$netlist" >"$out/netlist.v"
