#!/usr/bin/env bash
set -uo pipefail

build=${BUILD:-build}
jobs=${JOBS:-4}
seed=${SEED:-1}
logs=$build/ci
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.status "$logs"/*.share

# SHARE OF THE CORES
# The proofs start at once beside the tests, two at a time, because the
# allocator proof is the longest single job. The mutant copies run at nice
# 10, so that they take only the cores the tests and proofs leave idle. Run
# at the same priority, they starved the allocator proof past its time-out.
# No copy starts before the tests have ended, because the unit bench builds
# of the tests and those of four copies together took more than the 24 GB of
# the machine (the ramp limiter bench alone peaks near 4.4 GB). The copies
# then run one per core.
test_jobs=$(( jobs > 3 ? jobs - 2 : 1 ))
formal_jobs=2
share=$logs/mutants.share
echo 0 > "$share"

target() {
  local name=$1 start=$SECONDS
  shift
  "$@" > "$logs/$name.log" 2>&1 < /dev/null
  echo "$? $((SECONDS - start))" > "$logs/$name.status"
}

# TARGETS
target lint make --no-print-directory lint BUILD="$build" &
target elab make --no-print-directory elab BUILD="$build" &
target formal env FORMAL_JOBS="$formal_jobs" JOBS=1 SEED="$seed" \
  make --no-print-directory formal BUILD="$build" &
rm -f "$build/top/build.status"
target coverage make --no-print-directory coverage BUILD="$build" JOBS="$test_jobs" SEED="$seed" &
coverage_pid=$!
target mutants nice -n 10 make --no-print-directory mutants BUILD="$build" JOBS="$jobs" SEED="$seed" \
  MUTANT_SHARE="$share" &

wait "$coverage_pid"
echo "$jobs" > "$share"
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
