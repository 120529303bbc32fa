#!/usr/bin/env bash
# Runs one top-level test on the synthesized netlist in Verilator with the ASAP7 cell models.
set -euo pipefail
netlist=$1
build=$2
test=${3:-dir_gate_smoke}
jobs=${4:-2}
seed=${5:-1}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
test -f "$netlist" || { echo "gate-sim: no netlist $netlist"; exit 1; }
mkdir -p "$build/cells"

# CELL MODELS
# Verilator cannot read the UDP tables at the end of each library file, so
# they are cut from copies in the build folder. The flops they serve are
# modelled in dv/gate.
for name in AO INVBUF OA SIMPLE; do
  file=$cells/asap7sc7p5t_${name}_RVT_TT_201020.v
  test -f "$file" || { echo "gate-sim: no $file"; exit 1; }
  awk '/^primitive/ { skip = 1 } !skip { print } /^endprimitive/ { skip = 0 }' "$file" \
    > "$build/cells/$(basename "$file")"
done

# NETLIST
# The netlist's top is renamed so that dv/gate/hrt_pmc_gate.sv can give the
# testbench the typed ports it binds to. Concatenations of thousands of bits
# are broken over lines, because Verilator stops at 40,000 tokens on a line.
sed 's/^module hrt_pmc(/module hrt_pmc_netlist(/' "$netlist" \
  | awk 'length($0) > 10000 { gsub(/, /, ",\n") } { print }' > "$build/hrt_pmc_netlist.v"
grep -q '^module hrt_pmc_netlist(' "$build/hrt_pmc_netlist.v" \
  || { echo "gate-sim: no module hrt_pmc in $netlist"; exit 1; }

# TESTBENCH
# The functional coverage module binds to signals inside the RTL, which the
# netlist does not keep, so it is left out of the gate-level build.
grep -v 'hrt_tb_cover.sv$' dv/tb/hrt_tb.f > "$build/hrt_tb_gate.f"
grep -q 'hrt_tb.sv$' "$build/hrt_tb_gate.f" || { echo "gate-sim: no testbench in dv/tb/hrt_tb.f"; exit 1; }

# BUILD
start=$(date +%s)
if ! /usr/bin/time -v verilator --binary -j "$jobs" --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -CFLAGS -O0 --output-split 3000 --output-split-cfuncs 3000 \
  -Mdir "$build/obj" -o hrt_tb +incdir+dv/tests/top rtl/hrt_pkg.sv "$build"/cells/*.v \
  dv/gate/asap7_flops.v dv/gate/fakeram7_128x64.v "$build/hrt_pmc_netlist.v" dv/gate/hrt_pmc_gate.sv \
  -f "$build/hrt_tb_gate.f" --top-module hrt_tb > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "gate-sim: build failed after $(($(date +%s) - start)) s"
  exit 1
fi
echo "gate-sim: build $(($(date +%s) - start)) s, peak memory $(awk '/Maximum resident/ { print int($NF / 1024) }' "$build/build.log") MB"

# RUN
start=$(date +%s)
status=0
timeout 7200 "$build/obj/hrt_tb" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
  +verilator+rand+reset+2 > "$build/$test.log" 2>&1 < /dev/null || status=$?
echo "gate-sim: run $(($(date +%s) - start)) s, exit $status"
result=$(grep -E "^RESULT $test (PASS|FAIL)" "$build/$test.log" | tail -n 1 || true)
echo "${result:-RESULT $test FAIL (no RESULT line)}"
[[ $status -eq 0 && $result == "RESULT $test PASS"* ]] && ! grep -qE '%Error|Assertion failed' "$build/$test.log"
