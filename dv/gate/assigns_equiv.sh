#!/usr/bin/env bash
# Proves the assign rewrite of dv/gate/cell_assigns.py against the ASAP7 cell models, for every cell and on one netlist.
set -euo pipefail
netlist=$1
build=$2
top=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
gate=$root/dv/gate
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
combinational=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v)
test -f "$netlist" || { echo "assigns-equiv: no netlist $netlist"; exit 1; }
mkdir -p "$build"

# LIBRARY FOR YOSYS
# Yosys reads neither the UDP tables nor the conditional timing paths, and
# neither belongs to the function of a combinational cell, so both are cut.
library=()
for file in "${combinational[@]}"; do
  copy=$build/$(basename "$file")
  perl -0pe 's/^primitive.*?^endprimitive//gms; s/\bspecify\b.*?\bendspecify\b//gs' "$file" > "$copy"
  library+=("$copy")
done

# Gold reads the cell models, gate the rewrite. Both read the same flop
# models, so every state element and every net keeps its name and
# equiv_make pairs them. The SRAM macro is a black box, and expose -evert
# turns its pins into ports of the same name on both sides. The SAT models of
# equiv_simple have no asynchronous flops, so async2sync turns the reset and
# set pins of both sides into the same synchronous logic.
load() {
  local side=$1 design=$2
  shift 2
  cat <<SCRIPT
read_verilog -lib $gate/fakeram7_128x64.v
read_verilog $gate/asap7_flops.v $*
hierarchy -top $design
proc
setattr -mod -unset keep_hierarchy
flatten
expose -evert t:fakeram7_128x64
async2sync
opt_clean
rename $design $side
design -stash $side
SCRIPT
}

prove() {
  local name=$1 design=$2 gold=$3 rewritten=$4
  local log=$build/$name.log
  {
    load gold "$design" "${library[@]}" "$gold"
    load gate "$design" "$rewritten"
    cat <<SCRIPT
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
SCRIPT
  } > "$build/$name.ys"
  local start status=0
  start=$(date +%s)
  /usr/bin/time -v yosys -q -l "$log" "$build/$name.ys" > "$build/$name.out" 2>&1 || status=$?
  local summary
  summary=$(grep -A1 '^Found [0-9]* \$equiv cells' "$log" | tail -n 1 | sed 's/^ *//')
  echo "assigns-equiv: $name, ${summary:-no equiv_status summary}, $(($(date +%s) - start)) s," \
    "peak memory $(awk '/Maximum resident/ { print int($NF / 1024) }' "$build/$name.out") MB"
  [[ $status -eq 0 ]] && grep -q 'Equivalence successfully proven' "$log"
}

# EVERY CELL
python3 "$gate/cell_sample.py" "$build/cell_sample.v" "${combinational[@]}"
python3 "$gate/cell_assigns.py" "$build/cell_sample.v" "$build/cell_sample_assigns.v" "${combinational[@]}" \
  --kept-models "$gate/asap7_flops.v" > /dev/null
result=0
prove cells hrt_cell_sample "$build/cell_sample.v" "$build/cell_sample_assigns.v" || result=1

# NETLIST
python3 "$gate/cell_assigns.py" "$netlist" "$build/netlist_assigns.v" "${combinational[@]}" \
  --kept-models "$gate/asap7_flops.v,$gate/fakeram7_128x64.v" > "$build/cells.txt"
echo "assigns-equiv: $top, $(tail -n 1 "$build/cells.txt")"
prove netlist "$top" "$netlist" "$build/netlist_assigns.v" || result=1
exit $result
