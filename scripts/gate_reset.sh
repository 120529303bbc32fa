#!/usr/bin/env bash
# Simulates the synthesized netlist in Icarus from unknown state through reset and checks the control outputs.
set -euo pipefail
netlist=$1
build=$2
memory_gb=${3:-9}
root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
seq_models=$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v
test -f "$netlist" || { echo "gate-reset: no netlist $netlist"; exit 1; }
test -f "$seq_models" || { echo "gate-reset: no $seq_models"; exit 1; }
mkdir -p "$build"

# Port widths of the netlist's top module
widths=$("$root/scripts/netlist_ports.sh" "$netlist" hrt_pmc)
define() {
  local width
  width=$(awk -v port="$1" '$1 == port { print $2 }' <<< "$widths")
  [[ -n $width ]] || { echo "gate-reset: no port $1 in $netlist" >&2; exit 1; }
  echo "-D$2=$width"
}
defines=(
  "$(define apb_req_i APB_REQ_W)" "$(define apb_rsp_o APB_RSP_W)"
  "$(define core_req_i CORE_REQ_W)" "$(define core_rsp_o CORE_RSP_W)"
  "$(define vr_i VR_W)" "$(define therm_i THERM_W)"
)
for item in "${defines[@]}"; do
  [[ -n $item ]] || exit 1
done

# CELL MODELS
# Icarus gives every cell instance its own scope and port nets, which took
# over 10 GB for the full design. The combinational cells are rewritten as
# assigns of the same gates, and the flops keep their library models with the
# UDP tables and timing checks as shipped. The timing checks drive the delayed
# clock and data nets that the flop UDPs read, so they must not be cut.
start=$(date +%s)
combinational=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v)
python3 "$root/dv/gate/cell_assigns.py" "$netlist" "$build/hrt_pmc_assigns.v" "${combinational[@]}" \
  --kept-models "$seq_models" > "$build/cells.txt"
echo "gate-reset: $(tail -n 1 "$build/cells.txt"), $(($(date +%s) - start)) s"

# BUILD AND RUN
# Each step runs under a virtual memory cap, so that it fails on its own
# instead of starving the shared machine.
limit=$((memory_gb * 1024 * 1024))
peak() {
  awk '/Maximum resident/ { print int($NF / 1024) }' "$1"
}

start=$(date +%s)
if ! (ulimit -v "$limit" && exec /usr/bin/time -v iverilog -g2012 -o "$build/tb_gate_reset.vvp" \
  -s tb_gate_reset "${defines[@]}" "$seq_models" "$cells/empty.v" "$root/dv/gate/fakeram7_128x64.v" \
  "$build/hrt_pmc_assigns.v" "$root/dv/gate/tb_gate_reset.v") > "$build/build.log" 2>&1; then
  grep -v '^\s' "$build/build.log" | grep -v 'sorry: ifnone' | tail -n 20
  echo "gate-reset: build failed after $(($(date +%s) - start)) s, peak memory $(peak "$build/build.log") MB"
  exit 1
fi
echo "gate-reset: build $(($(date +%s) - start)) s, peak memory $(peak "$build/build.log") MB"

start=$(date +%s)
status=0
(ulimit -v "$limit" && exec /usr/bin/time -v timeout 7200 vvp -n "$build/tb_gate_reset.vvp") \
  > "$build/run.log" 2>&1 < /dev/null || status=$?
echo "gate-reset: run $(($(date +%s) - start)) s, exit $status, peak memory $(peak "$build/run.log") MB"
grep -v '^\s' "$build/run.log" | grep -v 'Command being timed' | head -n 30
grep -q '^RESULT gate_reset PASS' "$build/run.log" && [[ $status -eq 0 ]]
