#!/usr/bin/env bash
# Simulates the synthesized netlist in Icarus from unknown state through reset and checks the control outputs.
set -euo pipefail
netlist=$1
build=$2
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
test -f "$netlist" || { echo "gate-reset: no netlist $netlist"; exit 1; }
mkdir -p "$build"

# Port widths of the netlist's top module
widths=$("$(dirname "$0")/netlist_ports.sh" "$netlist" hrt_pmc)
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

models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v")
[[ ${#models[@]} -ge 5 ]] || { echo "gate-reset: cell models missing in $cells"; exit 1; }

start=$(date +%s)
if ! /usr/bin/time -v iverilog -g2012 -o "$build/tb_gate_reset.vvp" -s tb_gate_reset "${defines[@]}" \
  "${models[@]}" dv/gate/fakeram7_128x64.v "$netlist" dv/gate/tb_gate_reset.v \
  > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "gate-reset: build failed after $(($(date +%s) - start)) s"
  exit 1
fi
echo "gate-reset: build $(($(date +%s) - start)) s, peak memory $(awk '/Maximum resident/ { print int($NF / 1024) }' "$build/build.log") MB"

start=$(date +%s)
status=0
/usr/bin/time -v timeout 7200 vvp -n "$build/tb_gate_reset.vvp" > "$build/run.log" 2>&1 || status=$?
echo "gate-reset: run $(($(date +%s) - start)) s, exit $status, peak memory $(awk '/Maximum resident/ { print int($NF / 1024) }' "$build/run.log") MB"
grep -v '^\s' "$build/run.log" | grep -v 'Command being timed' | head -n 30
grep -q '^RESULT gate_reset PASS' "$build/run.log" && [[ $status -eq 0 ]]
