#!/usr/bin/env bash
# Prints each port of a module in a Yosys netlist with its width in bits.
set -euo pipefail
netlist=$1
top=$2
awk -v top="$top" '
  $1 == "module" { inside = ($2 == top || index($2, top "(") == 1) }
  inside && $1 == "endmodule" { inside = 0 }
  inside && ($1 == "input" || $1 == "output") {
    width = 1
    if (match($0, /\[[0-9]+:[0-9]+\]/)) {
      split(substr($0, RSTART + 1, RLENGTH - 2), range, ":")
      width = range[1] - range[2] + 1
    }
    name = $NF
    sub(/;$/, "", name)
    print name, width
  }' "$netlist"
