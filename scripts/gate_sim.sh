#!/usr/bin/env bash
# Runs one top-level test on the synthesized netlist in Verilator with the ASAP7 cell models.
set -euo pipefail
netlist=$1
build=$2
test=${3:-dir_gate_smoke}
jobs=${4:-2}
seed=${5:-1}
memory_gb=${6:-9}
hier_cells=${7:-0}
compile_jobs=${8:-0}
optimization=${9:--O0}
root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
test -f "$netlist" || { echo "gate-sim: no netlist $netlist"; exit 1; }
mkdir -p "$build"

# CELL MODELS
# The combinational cells become assigns of the gates in their library
# models, which keeps Verilator from elaborating 800,000 cell instances. The
# flops are written as the always blocks of the behavioural flops in dv/gate,
# because Verilator cannot read UDP tables and its inlining of flop instances
# grows faster than the square of their number (0.5 s for the 2,163 flops of
# a rail guard, 37 s for the 10,582 of the limit controller).
start=$(date +%s)
combinational=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v)
python3 "$root/dv/gate/cell_assigns.py" "$netlist" "$build/hrt_pmc_assigns.v" "${combinational[@]}" \
  --kept-models "$root/dv/gate/asap7_flops.v" --always-flops > "$build/cells.txt"
echo "gate-sim: $(tail -n 1 "$build/cells.txt"), $(($(date +%s) - start)) s"

# NETLIST
# The netlist's top is renamed so that dv/gate/hrt_pmc_gate.sv can give the
# testbench the typed ports it binds to. Concatenations of thousands of bits
# are broken over lines, because Verilator stops at 40,000 tokens on a line.
sed 's/^module hrt_pmc(/module hrt_pmc_netlist(/' "$build/hrt_pmc_assigns.v" \
  | awk 'length($0) > 10000 { gsub(/, /, ",\n") } { print }' > "$build/hrt_pmc_netlist.v"
grep -q '^module hrt_pmc_netlist(' "$build/hrt_pmc_netlist.v" \
  || { echo "gate-sim: no module hrt_pmc in $netlist"; exit 1; }

# HIERARCHICAL BLOCKS
# With hier_cells set, every module of at least that many cells and flops is
# verilated on its own. Each of those Verilator runs parses the whole netlist
# again before it drops the other modules, so none of them needs less memory
# than the parse of the full design.
: > "$build/hier.vlt"
hier_flags=()
if [[ $hier_cells -gt 0 ]]; then
  echo '`verilator_config' > "$build/hier.vlt"
  awk -v limit="$hier_cells" '
    $1 == "module" { name = $2; sub(/\(.*/, "", name); count = 0 }
    $1 == "assign" || /[ \t]\([ \t]*$/ { count++ }
    $1 == "endmodule" && count >= limit && name != "hrt_pmc_netlist" { printf "hier_block -module \"%s\"\n", name }
  ' "$build/hrt_pmc_netlist.v" >> "$build/hier.vlt"
  hier_flags=(--hierarchical "$build/hier.vlt")
  echo "gate-sim: $(($(wc -l < "$build/hier.vlt") - 1)) hierarchical blocks of $hier_cells cells or more"
fi

# TESTBENCH
# The functional coverage module binds to signals inside the RTL, which the
# netlist does not keep, so it is left out of the gate-level build.
grep -v 'hrt_tb_cover.sv$' dv/tb/hrt_tb.f > "$build/hrt_tb_gate.f"
grep -q 'hrt_tb.sv$' "$build/hrt_tb_gate.f" || { echo "gate-sim: no testbench in dv/tb/hrt_tb.f"; exit 1; }

# The test lists are copied without the process of every other test, which
# leaves the other tests uncalled, so Verilator drops them. The testbench
# alone took 61 s and 1,010 MB to verilate with every test and 11 s and 187 MB
# with one. The copies come first on the include path.
lean=$build/tests
mkdir -p "$lean"
for list in hrt_tests_closed.svh hrt_tests_directed.svh; do
  awk -v keep="${test}_process" '
    skip && /^end$/ { skip = 0; next }
    skip { next }
    $1 == "initial" && $2 == "begin" && $3 == ":" && $4 ~ /_process$/ && $4 != keep { skip = 1; next }
    { print }' "dv/tests/top/$list" > "$lean/$list"
done
grep -q "begin : ${test}_process\$" "$lean"/*.svh || { echo "gate-sim: no process for $test in the test lists"; exit 1; }

# BUILD
# dv/gate/model_build.sh verilates the model, and compiles it after the
# front end has ended and freed its memory, each step under the cap.
start=$(date +%s)
status=0
"$root/dv/gate/model_build.sh" "$build" "$memory_gb" "$jobs" "$compile_jobs" "$optimization" \
  -j "$jobs" -f "$root/dv/gate/verilator.f" "${hier_flags[@]}" -o hrt_tb +incdir+"$lean" +incdir+dv/tests/top \
  rtl/hrt_pkg.sv "$root/dv/gate/fakeram7_128x64.v" "$build/hrt_pmc_netlist.v" "$root/dv/gate/hrt_pmc_gate.sv" \
  -f "$build/hrt_tb_gate.f" --top-module hrt_tb > "$build/build.log" 2>&1 || status=$?
sed 's/^gate-build:/gate-sim:/' "$build/build.log"
if [[ $status -ne 0 ]]; then
  echo "gate-sim: build failed after $(($(date +%s) - start)) s"
  exit 1
fi
echo "gate-sim: build $(($(date +%s) - start)) s"

# RUN
limit=$((memory_gb * 1024 * 1024))
peak() {
  awk '/Maximum resident/ { print int($NF / 1024) }' "$1"
}
start=$(date +%s)
status=0
(ulimit -v "$limit" && exec /usr/bin/time -v timeout 7200 "$build/obj/hrt_tb" +test="$test" +seed="$seed" \
  +verilator+seed+"$seed" +verilator+rand+reset+2) > "$build/$test.log" 2>&1 < /dev/null || status=$?
echo "gate-sim: run $(($(date +%s) - start)) s, exit $status, peak memory $(peak "$build/$test.log") MB"
result=$(grep -E "^RESULT $test (PASS|FAIL)" "$build/$test.log" | tail -n 1 || true)
echo "${result:-RESULT $test FAIL (no RESULT line)}"
[[ $status -eq 0 && $result == "RESULT $test PASS"* ]] && ! grep -qE '%Error|Assertion failed' "$build/$test.log"
