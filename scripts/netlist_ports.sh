#!/usr/bin/env bash
# Prints each port of a module in a Yosys netlist with its width in bits.
set -euo pipefail
netlist=$1
top=$2

# The module name is read from the environment, because awk -v would eat the
# backslash of an escaped Yosys name. Function and task arguments of a netlist
# written with expressions are not ports.
top="$top" awk '
  BEGIN { top = ENVIRON["top"]; sub(/^\\/, "", top) }
  $1 == "module" {
    name = $2
    sub(/^\\/, "", name)
    inside = (name == top || index(name, top "(") == 1)
    found += inside
  }
  inside && $1 == "endmodule" { inside = 0 }
  inside && ($1 == "function" || $1 == "task") { skip = 1 }
  inside && ($1 == "endfunction" || $1 == "endtask") { skip = 0; next }
  inside && !skip && ($1 == "input" || $1 == "output") {
    width = 1
    if (match($0, /\[[0-9]+:[0-9]+\]/)) {
      split(substr($0, RSTART + 1, RLENGTH - 2), range, ":")
      width = range[1] - range[2]
      width = (width < 0 ? -width : width) + 1
    }
    name = $NF
    sub(/;$/, "", name)
    print name, width
  }
  END {
    if (!found) {
      print "netlist_ports: no module " top " in " FILENAME > "/dev/stderr"
      exit 1
    }
  }' "$netlist"
