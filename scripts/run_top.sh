#!/usr/bin/env bash
set -uo pipefail

name=$1
build=${2:-build}
seed=${3:-1}
log=$build/top/$name.log
out=$build/results/top-$name.txt
mkdir -p "$build/results"

# Coverage builds write one file per test under the build's coverage folder
sim_args=()
if [[ ${HRT_COVERAGE:-0} == 1 ]]; then
  mkdir -p "$build/coverage"
  sim_args=("+verilator+coverage+file+$build/coverage/top-$name.dat")
fi

timeout 1800 "$build/top/obj/hrt_tb" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
  +verilator+rand+reset+2 "${sim_args[@]}" > "$log" 2>&1 < /dev/null
status=$?

result=$(grep -E "^RESULT $name (PASS|FAIL)" "$log" | tail -n 1)
if [[ $status -eq 124 ]]; then
  echo "RESULT $name FAIL (wall-clock time-out)" > "$out"
elif [[ -z $result ]]; then
  error=$(grep -m 1 -E '%Error|%Fatal' "$log" | cut -c 1-160)
  echo "RESULT $name FAIL (no RESULT line, exit $status: $error)" > "$out"
elif [[ $result == *" FAIL"* ]]; then
  echo "$result" > "$out"
elif [[ $status -ne 0 ]] || grep -qE '%Error|Assertion failed' "$log"; then
  error=$(grep -m 1 -E '%Error|Assertion failed' "$log" | cut -c 1-160)
  echo "RESULT $name FAIL (passed its checks, but exit $status: $error)" > "$out"
else
  echo "$result" > "$out"
fi
