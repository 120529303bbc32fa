#!/usr/bin/env bash
set -uo pipefail

build=${BUILD:-build}
jobs=${JOBS:-4}
seed=${SEED:-1}
logs=$build/ci
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.status

# SHARE OF THE CORES
# The tests and their coverage take half the cores and the mutant copies the
# other half. The proofs run two at a time on top, because the longest of them
# sets their time and the others are short.
test_jobs=$(( jobs / 2 > 1 ? jobs / 2 : 1 ))
mutant_jobs=$(( jobs / 2 > 1 ? jobs / 2 : 1 ))
formal_jobs=2

target() {
  local name=$1 start=$SECONDS
  shift
  "$@" > "$logs/$name.log" 2>&1 < /dev/null
  echo "$? $((SECONDS - start))" > "$logs/$name.status"
}

# TARGETS
target lint make --no-print-directory lint BUILD="$build" &
target elab make --no-print-directory elab BUILD="$build" &
target coverage make --no-print-directory coverage BUILD="$build" JOBS="$test_jobs" SEED="$seed" &
target formal env FORMAL_JOBS="$formal_jobs" JOBS=1 SEED="$seed" \
  make --no-print-directory formal BUILD="$build" &
target mutants make --no-print-directory mutants BUILD="$build" JOBS="$mutant_jobs" SEED="$seed" &
wait

# REPORT
# Logs are printed whole in target order, then one line per target with its
# time, and the test summary again last.
status=0
for name in lint elab coverage formal mutants; do
  echo "==== make $name"
  cat "$logs/$name.log" 2> /dev/null || echo "ci: no log of make $name"
done
echo "==== make ci, $jobs cores"
for name in lint elab coverage formal mutants; do
  if [[ -f $logs/$name.status ]]; then
    read -r rc seconds < "$logs/$name.status"
  else
    rc=missing
    seconds=0
  fi
  verdict=PASS
  [[ $rc == 0 ]] || { verdict="FAIL ($rc)"; status=1; }
  printf 'CI %-8s %-10s %5d s\n' "$name" "$verdict" "$seconds"
done
grep -E '^[0-9]+ passed, [0-9]+ failed$' "$logs/coverage.log" | tail -n 1
exit $status
