#!/usr/bin/env bash
# Times the synthesized netlist at the slow and fast corners and prints the summary.
set -euo pipefail
work=$1
root=$(cd "$(dirname "$0")/.." && pwd)
results=$work/results/asap7/hrt_pmc/base
test -f "$results/1_synth.odb" || { echo "synth: no 1_synth.odb in $results"; exit 1; }

make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  HRT_SYN_DIR="$root/syn" HRT_VERILOG_FILES="$(sed "s|^|$root/|" "$root/rtl/hrt_pmc.f" | tr '\n' ' ')" \
  WORK_HOME="$work" RUN_SCRIPT="$root/scripts/sta_report.tcl" \
  HRT_STA_DESIGN=1_synth.odb HRT_STA_SDC=1_synth.sdc HRT_STA_STAGE=synth \
  HRT_STA_REPORT="$work/synth_timing.txt" run > "$work/synth_sta.log" 2>&1 \
  || { tail -n 30 "$work/synth_sta.log"; exit 1; }

grep -q '^scenes WC BC' "$work/synth_timing.txt" || { echo "synth: slow and fast scenes missing"; exit 1; }
grep -q '^worst slack max' "$work/synth_timing.txt" || { echo "synth: no setup slack in report"; exit 1; }
grep -q '^worst slack min' "$work/synth_timing.txt" || { echo "synth: no hold slack in report"; exit 1; }
tail -n 1 "$work/reports/asap7/hrt_pmc/base/synth_stat.txt" > /dev/null
grep -E 'Chip area for top module|cells$' "$work/reports/asap7/hrt_pmc/base/synth_stat.txt" | tail -n 2
cat "$work/synth_timing.txt"
