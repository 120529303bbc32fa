#!/usr/bin/env bash
# Verilates and compiles one synthesized netlist alone, with the cell models and options of the gate-level test.
set -euo pipefail
netlist=$1
build=$2
top=$3
jobs=${4:-2}
memory_gb=${5:-9}
read -r -a extra <<< "${6:-}"
compile_jobs=${7:-0}
optimization=${8:--O0}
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
# The model is linked with Verilator's own main, so the build ends in a
# binary that is started once. With no stimulus it settles its initial state
# at time 0 and ends.
start=$(date +%s)
"$gate/model_build.sh" "$build" "$memory_gb" "$jobs" "$compile_jobs" "$optimization" \
  -j "$jobs" -f "$gate/verilator.f" "${extra[@]}" "$gate/fakeram7_128x64.v" "$build/netlist.v" \
  --top-module "$plain_top" -o "$plain_top" || { echo "gate-build: failed after $(($(date +%s) - start)) s"; exit 1; }
echo "gate-build: whole build $(($(date +%s) - start)) s"

# RUN
status=0
(ulimit -v $((memory_gb * 1024 * 1024)) && exec /usr/bin/time -v timeout 600 "$build/obj/$plain_top" \
  +verilator+rand+reset+2) > "$build/run.log" 2>&1 < /dev/null || status=$?
grep -q '^- S i m u l a t i o n   R e p o r t' "$build/run.log" && [[ $status -eq 0 ]] \
  || { tail -n 20 "$build/run.log"; echo "gate-build: model run failed with status $status"; exit 1; }
echo "gate-build: model ran, peak memory $(awk '/Maximum resident/ { print int($NF / 1024) }' "$build/run.log") MB"
