#!/usr/bin/env bash
# Checks a routed unit: both scenes timed clean, every net routed, no router DRC violation.
set -euo pipefail
work=$1
unit=${2:-hrt_pmc}
root=$(cd "$(dirname "$0")/.." && pwd)
results=$work/results/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
logs=$work/logs/asap7/$unit/base
for file in "$results/6_final.odb" "$results/6_final.spef" "$reports/5_route_drc.rpt" "$logs/5_2_route.log"; do
  test -f "$file" || { echo "pnr: no $file"; exit 1; }
done

make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  HRT_SYN_DIR="$root/syn" HRT_UNIT="$unit" HRT_VERILOG_FILES="$(sed "s|^|$root/|" "$root/rtl/hrt_pmc.f" | tr '\n' ' ')" \
  WORK_HOME="$work" RUN_SCRIPT="$root/scripts/sta_report.tcl" \
  HRT_STA_DESIGN=6_final.odb HRT_STA_SDC=6_final.sdc HRT_STA_STAGE=route \
  HRT_STA_REPORT="$work/pnr_timing.txt" run > "$work/pnr_sta.log" 2>&1 \
  || { tail -n 30 "$work/pnr_sta.log"; exit 1; }

status=0
fail() {
  echo "pnr: $*"
  status=1
}

# TIMING, ROUTING AND SIZE
declare -A seen
while read -r line; do
  if [[ $line =~ ^(WC|BC)\ (setup|hold)\ wns\ (-?[0-9.]+)\ tns\ (-?[0-9.]+)\ endpoints\ [0-9]+$ ]]; then
    seen[${BASH_REMATCH[1]}_${BASH_REMATCH[2]}]=1
    awk -v s="${BASH_REMATCH[3]}" 'BEGIN { exit !(s < 0) }' && fail "negative ${BASH_REMATCH[2]} slack in ${BASH_REMATCH[1]}: $line"
  elif [[ $line =~ ^(WC|BC)\ output_hold\ wns\ (-?[0-9.]+)\ endpoints\ [0-9]+$ ]]; then
    seen[${BASH_REMATCH[1]}_output_hold]=1
    awk -v s="${BASH_REMATCH[2]}" 'BEGIN { exit !(s < 0) }' && fail "negative output hold slack in ${BASH_REMATCH[1]}: $line"
  elif [[ $line =~ ^unrouted\ nets\ ([0-9]+)$ ]]; then
    seen[unrouted]=1
    [[ ${BASH_REMATCH[1]} -eq 0 ]] || fail "${BASH_REMATCH[1]} unrouted nets"
  elif [[ $line =~ ^cells\ [0-9]+\ area\ [0-9.]+$ ]]; then
    seen[cells]=1
  else
    fail "unparsed line in timing report: $line"
  fi
done < "$work/pnr_timing.txt"
for key in WC_setup WC_hold BC_setup BC_hold WC_output_hold BC_output_hold unrouted cells; do
  [[ -n ${seen[$key]:-} ]] || fail "no $key figure in $work/pnr_timing.txt"
done

# ROUTER DRC
# The router lists every violation it leaves, and reports the count at its end.
drc=$(grep -c '^violation type' "$reports/5_route_drc.rpt" || true)
route_count=$(sed -n 's/.*Number of violations = \([0-9]\+\).*/\1/p' "$logs/5_2_route.log" | tail -n 1)
[[ -n $route_count ]] || fail "no violation count in $logs/5_2_route.log"
[[ $drc -eq 0 && ${route_count:-1} -eq 0 ]] || fail "router DRC violations: report $drc, router ${route_count:-none}"

# WALL TIME AND MEMORY
# Every stage log ends with the time line of its step.
time_lines=$(cat "$logs"/[1-6]_*.log | grep -c '^Elapsed time:' || true)
[[ $time_lines -gt 0 ]] || fail "no stage times in $logs"
cat "$logs"/[1-6]_*.log | awk '
  /^Elapsed time:/ {
    split($3, part, "[:.[]")
    n = 0
    for (i = 1; i in part && part[i] ~ /^[0-9]+$/; i++) n++
    # h:mm:ss.xx or mm:ss.xx
    if (n == 4) seconds += part[1] * 3600 + part[2] * 60 + part[3]
    else seconds += part[1] * 60 + part[2]
    match($0, /Peak memory: [0-9]+KB/)
    kb = substr($0, RSTART + 13, RLENGTH - 15) + 0
    if (kb > peak) peak = kb
  }
  END { printf "wall time %d s\npeak memory %.0f MB\n", seconds, peak / 1024 }' >> "$work/pnr_timing.txt"

cat "$work/pnr_timing.txt"
echo "router DRC violations: $drc"
exit $status
