#!/usr/bin/env bash
# Times the routed design at both corners and checks routing and DRC results.
set -euo pipefail
work=$1
root=$(cd "$(dirname "$0")/.." && pwd)
results=$work/results/asap7/hrt_pmc/base
reports=$work/reports/asap7/hrt_pmc/base
test -f "$results/6_final.odb" || { echo "pnr: no 6_final.odb in $results"; exit 1; }

make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  HRT_SYN_DIR="$root/syn" HRT_VERILOG_FILES="$(sed "s|^|$root/|" "$root/rtl/hrt_pmc.f" | tr '\n' ' ')" \
  WORK_HOME="$work" RUN_SCRIPT="$root/scripts/sta_report.tcl" \
  HRT_STA_DESIGN=6_final.odb HRT_STA_SDC=6_final.sdc HRT_STA_STAGE=route \
  HRT_STA_REPORT="$work/pnr_timing.txt" run > "$work/pnr_sta.log" 2>&1 \
  || { tail -n 30 "$work/pnr_sta.log"; exit 1; }
cat "$work/pnr_timing.txt"

status=0
grep -q '^scenes WC BC' "$work/pnr_timing.txt" || { echo "pnr: slow and fast scenes missing"; exit 1; }
for kind in max min; do
  slack=$(awk -v k="$kind" '$1 == "worst" && $3 == k { print $4 }' "$work/pnr_timing.txt")
  [[ -n $slack ]] || { echo "pnr: no $kind slack in report"; exit 1; }
  if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    echo "pnr: negative $kind slack $slack"
    status=1
  fi
done

drc=$reports/5_route_drc.rpt
test -f "$drc" || { echo "pnr: no $drc"; exit 1; }
violations=$(grep -c 'violation' "$drc" || true)
echo "router DRC violations: $violations"
[[ $violations -eq 0 ]] || status=1
exit $status
