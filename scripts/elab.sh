#!/usr/bin/env bash
set -euo pipefail

filelist=$1
work=${2:-build/elab}
mkdir -p "$work"
rm -f "$work/design.il"
log=$work/yosys.log
export TMPDIR=/tmp

# LATCHES, LOOPS AND DRIVERS
status=0
yosys -q -l "$log" -p "read_slang -DSYNTHESIS -f $filelist --top hrt_pmc; \
  hierarchy -check -top hrt_pmc; proc; flatten; stat; \
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; check -assert; \
  write_rtlil $work/design.il" || status=$?

# The log must show every pass and a clean check, so a run that stopped early
# or changed its output format fails instead of passing quietly.
for section in 'Executing HIERARCHY pass' 'Executing PROC pass' 'Executing FLATTEN pass' \
  'Executing CHECK pass'; do
  if ! grep -q "$section" "$log"; then
    echo "elab: section '$section' missing from $log"
    status=1
  fi
done
if ! grep -qE '^Found and reported 0 problems\.' "$log"; then
  echo "elab: check reported problems"
  grep -E 'found logic loop|multiple conflicting drivers|is used but has no driver|Found and reported' "$log" | head -n 40
  status=1
fi
# read_slang ties a variable that nothing drives to x through a buffer, which
# check does not report, so such buffers are looked for in the netlist.
if [[ -f $work/design.il ]]; then
  undriven=$(awk '/^ *cell \$buf /{buf=1} /^ *end$/{buf=0} buf && /connect \\A .*[0-9]+'"'"'[x]+/{print}' \
    "$work/design.il" | wc -l)
  if [[ $undriven -ne 0 ]]; then
    echo "elab: $undriven undriven nets (buffers of x in $work/design.il)"
    status=1
  fi
fi
if grep -iE 'latch|logic loop|conflicting driver|no driver|undriven' "$log" | grep -i warning; then
  status=1
fi

# Other frontend warnings are shown without failing the run
grep -E '^[^ ]+:[0-9]+:[0-9]+: warning' "$log" | sed 's/^/elab: /' || true

if [[ $status -ne 0 ]]; then
  echo "elab: FAIL (log in $log)"
  exit 1
fi
echo "elab: PASS"
