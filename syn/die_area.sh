#!/usr/bin/env bash
# Prints the die and core boxes of a unit run from its synthesized cell area and port count.
set -euo pipefail
work=$1
unit=$2
netlist=$work/results/asap7/$unit/base/1_2_yosys.v
stat=$work/reports/asap7/$unit/base/synth_stat.txt
test -f "$netlist" || { echo "die_area: no $netlist" >&2; exit 1; }
test -f "$stat" || { echo "die_area: no $stat" >&2; exit 1; }

area=$(awk '/Chip area for (top )?module/ { value = $NF } END { print value }' "$stat")
[[ -n $area ]] || { echo "die_area: no chip area in $stat" >&2; exit 1; }

# Port bits of the top module
pins=$("$(dirname "$0")/../scripts/netlist_ports.sh" "$netlist" "$unit" | awk '{ total += $2 } END { print total + 0 }')
[[ $pins -gt 0 ]] || { echo "die_area: no ports of $unit in $netlist" >&2; exit 1; }

# Cells at 45 percent utilization, and pins two tracks apart on M4 and M6
# (left and right) and on M5 and M7 (top and bottom), 18.2 pins per um of
# edge, with a fifth spare. A 1.08 um ring lies outside the core.
awk -v area="$area" -v pins="$pins" 'BEGIN {
  by_cells = sqrt(area / 0.45)
  by_pins = pins / (4 * 18.2) * 1.25
  core = (by_cells > by_pins) ? by_cells : by_pins
  if (core < 10) core = 10
  core = int(core / 0.54 + 1) * 0.54
  die = core + 2.16
  printf "HRT_DIE_AREA=\"0 0 %.2f %.2f\" HRT_CORE_AREA=\"1.08 1.08 %.2f %.2f\"\n", die, die, die - 1.08, die - 1.08
  printf "die %.2f um, cell area %s um2, %d port bits\n", die, area, pins > "/dev/stderr"
}'
