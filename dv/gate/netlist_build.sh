#!/usr/bin/env bash
# Verilates and compiles one synthesized netlist alone, with the cell models and options of the gate-level test.
set -euo pipefail
netlist=$1
build=$2
top=$3
jobs=${4:-2}
memory_gb=${5:-9}
read -r -a extra <<< "${6:-}"
root=$(cd "$(dirname "$0")/../.." && pwd)
gate=$root/dv/gate
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
test -f "$netlist" || { echo "gate-build: no netlist $netlist"; exit 1; }
build=$build/$(sed 's/[^A-Za-z0-9_]/_/g' <<< "$top")
mkdir -p "$build"

# CELL MODELS
# The top may be any module of a hierarchical netlist, for example one unit
# of the full design, whose names the rewrite turns into plain identifiers.
# The flops are written as always blocks, as in scripts/gate_sim.sh, so that
# a unit build measures the same Verilator stages as the full one.
start=$(date +%s)
read -r plain_top modules < <(python3 "$gate/netlist_subtree.py" "$netlist" "$top" "$build/subtree.v")
python3 "$gate/cell_assigns.py" "$build/subtree.v" "$build/netlist_assigns.v" \
  "$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v --kept-models "$gate/asap7_flops.v" --always-flops \
  > "$build/cells.txt"
awk 'length($0) > 10000 { gsub(/, /, ",\n") } { print }' "$build/netlist_assigns.v" > "$build/netlist.v"
echo "gate-build: $top, $modules, $(tail -n 1 "$build/cells.txt"), $(($(date +%s) - start)) s"

# VERILATE AND COMPILE
start=$(date +%s)
rm -rf "$build/obj"
status=0
(ulimit -v $((memory_gb * 1024 * 1024)) && exec /usr/bin/time -v verilator --cc --build -j "$jobs" \
  -f "$gate/verilator.f" "${extra[@]}" -Mdir "$build/obj" "$gate/fakeram7_128x64.v" \
  "$build/netlist.v" --top-module "$plain_top") > "$build/build.log" 2>&1 || status=$?
stats=$(find "$build/obj" -maxdepth 1 -name '*__stats.txt' | head -n 1)
total=$(($(date +%s) - start))
peak=$(awk '/Maximum resident/ { print int($NF / 1024) }' "$build/build.log")
if [[ $status -ne 0 || -z $stats ]]; then
  grep -v '^\s' "$build/build.log" | grep -v '^-' | tail -n 20
  echo "gate-build: failed after $total s, peak memory $peak MB"
  exit 1
fi
front=$(awk '/Elapsed time \(sec\), TOTAL/ { print int($NF) }' "$stats")
echo "gate-build: verilator $front s, peak memory $(awk '/Peak Memory Usage/ { print $NF }' "$stats") MB," \
  "parse $(awk '/Memory current \(MB\), 001_cells/ { print int($NF) }' "$stats") MB"
echo "gate-build: C++ $((total - front)) s, $(find "$build/obj" -name '*.cpp' | wc -l) files"
echo "gate-build: whole build $total s, peak memory $peak MB"
