#!/usr/bin/env bash
# Times a synthesized unit at the slow and fast corners and prints its size by module.
set -euo pipefail
work=$1
unit=${2:-hrt_pmc}
root=$(cd "$(dirname "$0")/.." && pwd)
results=$work/results/asap7/$unit/base
stat=$work/reports/asap7/$unit/base/synth_stat.txt
test -f "$results/1_synth.odb" || { echo "synth: no 1_synth.odb in $results"; exit 1; }
test -f "$stat" || { echo "synth: no $stat"; exit 1; }

make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  HRT_SYN_DIR="$root/syn" HRT_UNIT="$unit" HRT_VERILOG_FILES="$(sed "s|^|$root/|" "$root/rtl/hrt_pmc.f" | tr '\n' ' ')" \
  WORK_HOME="$work" RUN_SCRIPT="$root/scripts/sta_report.tcl" \
  HRT_STA_DESIGN=1_synth.odb HRT_STA_SDC=1_synth.sdc HRT_STA_STAGE=synth \
  HRT_STA_REPORT="$work/synth_timing.txt" run > "$work/synth_sta.log" 2>&1 \
  || { tail -n 30 "$work/synth_sta.log"; exit 1; }

# MODULES
# Each kept module with its own cells and area, then the whole unit
# Yosys prints a large local area in E notation, so the area is taken from
# the chip area line that closes each module.
awk '
  /^=== .* ===$/ { module = $2; cells = "" }
  /^ +[0-9]+ +[^ ]+ +cells$/ { cells = $1 }
  /Chip area for module/ {
    last = $NF
    if (module != "" && module != "design" && cells != "") printf "module %s cells %s area %s\n", module, cells, $NF
  }
  /Chip area for top module/ { top = $NF; top_cells = cells }
  END {
    if (top == "") {
      top = last
      top_cells = cells
    }
    if (top_cells != "") printf "total cells %s\n", top_cells
    if (top != "") printf "total area %s\n", top
  }
' "$stat" | tee "$work/synth_modules.txt"
grep -q '^total area' "$work/synth_modules.txt" || { echo "synth: no total area in $stat"; exit 1; }

status=0
for scene in WC BC; do
  for check in setup hold; do
    grep -q "^$scene $check wns " "$work/synth_timing.txt" \
      || { echo "synth: no $scene $check slack in report"; status=1; }
  done
done
cat "$work/synth_timing.txt"
exit $status
