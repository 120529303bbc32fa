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
build=$build/$(sed 's/[^A-Za-z0-9_]/_/g' <<< "$top")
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

# Gold reads the cell models and gate the rewrite. The SRAM macro is a black
# box on both sides, and expose -evert turns its pins into ports named after
# the instance, so the miter compares the logic between the same cut points.
# In a combinational proof the flops are black boxes too, and a miter that
# ABC proves unsatisfiable shows that both sides compute the same next state
# and the same outputs from any state. In a sequential proof gold reads the
# behavioural flops of dv/gate/asap7_flops.v and gate their always blocks as
# the rewrite writes them for Verilator. Both sides then go through the same
# conversion of asynchronous set and reset, and ABC proves the miter from the
# all-zero state with register correspondence (dprove).
load() {
  local side=$1 design=$2 mode=$3
  shift 3
  if [[ $mode == combinational ]]; then
    cat <<SCRIPT
read_verilog -lib $gate/fakeram7_128x64.v $gate/asap7_flops.v
read_verilog $*
hierarchy -top $design
setattr -mod -unset keep_hierarchy
flatten
expose -evert t:fakeram7_128x64 t:DFF*_ASAP7_75t_R
opt_clean
rename $design $side
design -stash $side
SCRIPT
  else
    cat <<SCRIPT
read_verilog -lib $gate/fakeram7_128x64.v
read_verilog $*
hierarchy -top $design
setattr -mod -unset keep_hierarchy
proc
flatten
expose -evert t:fakeram7_128x64
async2sync
setundef -zero
opt_clean
rename $design $side
design -stash $side
SCRIPT
  fi
}

prove() {
  local name=$1 mode=$2 design=$3 gold=$4 rewritten=$5 renamed=${6:-$3}
  local gold_files=("${library[@]}" "$gold") engine=iprove
  if [[ $mode == sequential ]]; then
    gold_files=("$gate/asap7_flops.v" "${gold_files[@]}")
    engine=dprove
  fi
  {
    load gold "$design" "$mode" "${gold_files[@]}"
    load gate "$renamed" "$mode" "$rewritten"
    cat <<SCRIPT
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
delete t:\$scopeinfo
techmap
opt_clean
dffunmap
aigmap
write_aiger $build/$name.aig
SCRIPT
  } > "$build/$name.ys"
  local start status=0
  start=$(date +%s)
  /usr/bin/time -v yosys -q -l "$build/$name.log" "$build/$name.ys" > "$build/$name.out" 2>&1 || status=$?
  local memory
  memory=$(awk '/Maximum resident/ { print int($NF / 1024) }' "$build/$name.out")
  if [[ $status -ne 0 ]]; then
    grep ERROR "$build/$name.log" | head -n 3
    echo "assigns-equiv: $name, no miter, peak memory $memory MB"
    return 1
  fi
  yosys-abc -c "read_aiger $build/$name.aig; print_stats; $engine" > "$build/$name.abc" 2>&1 || status=$?
  local shape verdict latches
  shape=$(grep -o 'i/o = *[0-9]*/ *[0-9]*  *lat = *[0-9]*  *and = *[0-9]*' "$build/$name.abc" | tr -s ' ')
  verdict=$(grep -oE '^(UNSATISFIABLE|SATISFIABLE|UNDECIDED)|Networks are (equivalent|not equivalent|undecided)' \
    "$build/$name.abc" | head -n 1)
  echo "assigns-equiv: $name, miter ${shape:-unread}, ${verdict:-no verdict}, $(($(date +%s) - start)) s," \
    "peak memory $memory MB"
  latches=$(grep -oE 'lat = [0-9]+' <<< "$shape" | grep -oE '[0-9]+' || true)
  [[ $status -eq 0 && $shape == *"/ 1 lat = "* ]] || return 1
  if [[ $mode == combinational ]]; then
    [[ $verdict == UNSATISFIABLE && $latches == 0 ]]
  else
    [[ $verdict == "Networks are equivalent" && $latches -gt 0 ]]
  fi
}

rewrite() {
  python3 "$gate/cell_assigns.py" "$1" "$2" "${combinational[@]}" --kept-models "$gate/asap7_flops.v" "${@:3}"
}

# EVERY CELL
python3 "$gate/cell_sample.py" "$build/cell_sample.v" "${combinational[@]}"
rewrite "$build/cell_sample.v" "$build/cell_sample_assigns.v" > /dev/null
result=0
prove cells combinational hrt_cell_sample "$build/cell_sample.v" "$build/cell_sample_assigns.v" || result=1

# EVERY FLOP
python3 "$gate/cell_sample.py" "$build/flop_sample.v" "${combinational[@]}" --flops "$gate/asap7_flops.v"
rewrite "$build/flop_sample.v" "$build/flop_sample_always.v" --always-flops > /dev/null
prove flops sequential hrt_cell_sample "$build/flop_sample.v" "$build/flop_sample_always.v" || result=1

# NETLIST
# The top may be any module of a hierarchical netlist, for example one unit
# of the full design, whose names the rewrite turns into plain identifiers.
# The rewrite with flop instances is what Icarus reads, and the one with
# always blocks is what Verilator reads.
read -r plain_top modules < <(python3 "$gate/netlist_subtree.py" "$netlist" "$top" "$build/subtree.v")
[[ -n ${plain_top:-} ]] || { echo "assigns-equiv: no module $top in $netlist"; exit 1; }
rewrite "$build/subtree.v" "$build/subtree_assigns.v" > "$build/cells.txt"
echo "assigns-equiv: $top, $modules, $(tail -n 1 "$build/cells.txt")"
prove netlist combinational "$top" "$build/subtree.v" "$build/subtree_assigns.v" "$plain_top" || result=1
rewrite "$build/subtree.v" "$build/subtree_always.v" --always-flops > /dev/null
prove netlist_flops sequential "$top" "$build/subtree.v" "$build/subtree_always.v" "$plain_top" || result=1
exit $result
