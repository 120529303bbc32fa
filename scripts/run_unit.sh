#!/usr/bin/env bash
set -uo pipefail

name=$1
build=$(realpath -m "${2:-build}")
seed=${3:-1}
dir=dv/unit/$name
work=$build/unit/$name
out=$build/results/unit-$name.txt
mkdir -p "$work" "$build/results"
: > "$out"

# Coverage builds write one file per bench under the build's coverage folder
coverage_flags=()
coverage_dir=$build/coverage
if [[ ${HRT_COVERAGE:-0} == 1 ]]; then
  coverage_flags=(--coverage-line --coverage-user)
  mkdir -p "$coverage_dir"
fi

# A unit with its own Makefile builds and runs through it
if [[ -f $dir/Makefile ]]; then
  sim_args=()
  if [[ ${HRT_COVERAGE:-0} == 1 ]]; then
    sim_args=("+verilator+coverage+file+$coverage_dir/unit-$name.dat")
  fi
  if make -C "$dir" test BUILD_DIR="$work" SEED="$seed" JOBS="${VERILATOR_JOBS:-2}" \
    VERILATOR_FLAGS="${coverage_flags[*]}" SIM_ARGS="${sim_args[*]}" \
    > "$work/run.log" 2>&1 < /dev/null; then
    status=0
  else
    status=$?
  fi
  grep -E '^RESULT [^ ]+ (PASS|FAIL)' "$work/run.log" | sed "s/^RESULT /RESULT $name./" >> "$out"
  if [[ $status -ne 0 ]] || grep -qE '^%Error|Assertion failed' "$work/run.log"; then
    echo "RESULT unit_$name FAIL (exit $status or error in $work/run.log)" >> "$out"
  elif [[ ! -s $out ]]; then
    echo "RESULT unit_$name FAIL (no RESULT line in $work/run.log)" >> "$out"
  fi
  exit 0
fi

shopt -s nullglob
benches=("$dir"/tb_*.sv)
if [[ ${#benches[@]} -eq 0 || ! -f $dir/files.f ]]; then
  echo "RESULT unit_$name FAIL (no tb_*.sv or files.f)" > "$out"
  exit 0
fi

# OPTIMISATION
# Benches with large C++ and short runs are compiled at -O0 (ramp 108 MB, 12
# minutes to compile at -O1 and 4 s to run). The actuator and estimator benches
# ran 4 and 10 times longer at -O0, so they and the rest stay at -O1.
case $name in
  allocator | ramp | thermal) optimisation=-O0 ;;
  *) optimisation=-O1 ;;
esac

for bench in "${benches[@]}"; do
  top=$(basename "$bench" .sv)
  log=$work/$top
  mkdir -p "$log"
  extra=()
  grep -qx "$bench" "$dir/files.f" || extra=("$bench")

  if ! verilator --binary -j "${VERILATOR_JOBS:-2}" --assert --timing -Wno-fatal "${coverage_flags[@]}" \
    --x-assign unique --x-initial unique -CFLAGS "$optimisation" -Mdir "$log/obj" -o "$top" \
    +incdir+"$dir" -f "$dir/files.f" "${extra[@]}" --top-module "$top" \
    > "$log/build.log" 2>&1 < /dev/null; then
    echo "RESULT ${top} FAIL (build failed, see $log/build.log)" >> "$out"
    continue
  fi

  sim_args=()
  if [[ ${HRT_COVERAGE:-0} == 1 ]]; then
    sim_args=("+verilator+coverage+file+$coverage_dir/unit-$top.dat")
  fi
  timeout 600 "$log/obj/$top" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    "${sim_args[@]}" > "$log/run.log" 2>&1 < /dev/null
  status=$?

  before=$(wc -l < "$out")
  grep -E '^RESULT [^ ]+ (PASS|FAIL)' "$log/run.log" | sed "s/^RESULT /RESULT $name./" >> "$out"
  if [[ $status -ne 0 ]] || grep -qE '^%Error|Assertion failed' "$log/run.log"; then
    echo "RESULT ${top} FAIL (exit $status or error in $log/run.log)" >> "$out"
  elif [[ $(wc -l < "$out") -eq $before ]]; then
    echo "RESULT ${top} FAIL (no RESULT line in $log/run.log)" >> "$out"
  fi
done
