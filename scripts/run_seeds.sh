#!/usr/bin/env bash
set -uo pipefail

build=$1
jobs=$2
shift 2
binary=$(realpath "$build/top/obj")
status=0

# Each seed gets its own results and logs, and shares the one binary
for seed in "$@"; do
  seed_build=$build/seeds/$seed
  rm -rf "$seed_build"
  mkdir -p "$seed_build/top"
  ln -s "$binary" "$seed_build/top/obj"
  scripts/top_tests.sh | xargs -r -P "$jobs" -I{} scripts/run_top.sh {} "$seed_build" "$seed"
done

# SUMMARY
for seed in "$@"; do
  echo "Seed $seed"
  scripts/summary.sh "$build/seeds/$seed/results" dv/known_failures.txt || status=1
done
exit $status
