#!/usr/bin/env bash
# Verilates a gate-level model, and compiles it once Verilator has ended, each step under the memory cap.
set -euo pipefail
build=$1
memory_gb=$2
jobs=$3
compile_jobs=$4
optimization=$5
shift 5
label=gate-build

# The front end of the full netlist holds 8.4 GB until it exits, and with
# --build the compilers ran beside it, which needed about 14.6 GB at two jobs.
# Verilator therefore runs without --build, and the compile starts after it.
#
# Each compiler of the full netlist passed 3 GB on its first files, because
# every file includes the model header, so one compile job is allowed per
# 4 GB of the cap and no more than the jobs asked for. Each compile process
# is capped at its share of the cap, which bounds the step as a whole.
if [[ $compile_jobs -le 0 ]]; then
  compile_jobs=$((memory_gb / 4))
  [[ $compile_jobs -le $jobs ]] || compile_jobs=$jobs
  [[ $compile_jobs -ge 1 ]] || compile_jobs=1
fi
limit=$((memory_gb * 1024 * 1024))
share=$((limit / compile_jobs))
step_limit=${GATE_STEP_TIMEOUT:-6h}

peak() {
  awk '/Maximum resident/ { print int($NF / 1024) }' "$1"
}

# MEMORY SAMPLES
# Every 15 s the resident memory of the step's Verilator and compiler
# processes is added up, so that a step stopped at the cap or by hand shows
# how far it got.
sample() {
  local pid=$1 since=$2 step=$3
  while kill -0 "$pid" 2> /dev/null; do
    sleep 15
    ps -eo pid=,ppid=,rss=,comm= | awk -v top="$pid" -v elapsed=$(($(date +%s) - since)) -v step="$step" \
      -v objects="$(find "$build/obj" -name '*.o' 2> /dev/null | wc -l)" \
      -v sources="$(find "$build/obj" -name '*.cpp' 2> /dev/null | wc -l)" '
      { parent[$1] = $2; rss[$1] = $3; name[$1] = $4 }
      END {
        for (p in parent) {
          q = p
          while ((q in parent) && q != top && q > 1) q = parent[q]
          if (q != top) continue
          if (name[p] == "verilator_bin") front += rss[p]
          if (name[p] ~ /^(cc1plus|ld)/) { compilers++; compile += rss[p] }
        }
        printf "%s %d s: verilator_bin %d MB, %d compilers %d MB, objects %d of %d sources\n",
          step, elapsed, front / 1024, compilers, compile / 1024, objects, sources
      }'
  done
}

# Runs one step under its cap, its time limit and /usr/bin/time. A step
# stopped by the kernel, the cap or the time limit returns non-zero.
run_step() {
  local step=$1 cap=$2 log=$3
  shift 3
  local start status=0 sampler
  start=$(date +%s)
  (ulimit -v "$cap" && exec /usr/bin/time -v timeout "$step_limit" "$@") > "$log" 2>&1 &
  local pid=$!
  sample "$pid" "$start" "$step" >> "$build/progress.log" &
  sampler=$!
  wait "$pid" || status=$?
  kill "$sampler" 2> /dev/null || true
  wait "$sampler" 2> /dev/null || true
  local seconds=$(($(date +%s) - start))
  local most
  most=$(awk -v step="$step" '$1 == step && $5 + $9 >= m { m = $5 + $9; n++ }
    END { print n ? "sampled at " m " MB" : "not sampled" }' "$build/progress.log")
  if [[ $status -ne 0 ]]; then
    grep -v '^\s' "$log" | grep -v '^-' | tail -n 20
    tail -n 3 "$build/progress.log"
    [[ $status -ne 124 ]] || echo "$label: $step stopped at its time limit of $step_limit"
    grep -q 'Command terminated by signal' "$log" && grep 'Command terminated by signal' "$log"
    echo "$label: $step failed with status $status after $seconds s, peak memory $(peak "$log") MB"
    return 1
  fi
  echo "$label: $step $seconds s, largest process $(peak "$log") MB, step total $most"
}

# VERILATE
mkdir -p "$build"
rm -rf "$build/obj"
: > "$build/progress.log"
run_step verilate "$limit" "$build/verilate.log" verilator --cc --exe --main -Mdir "$build/obj" "$@" || exit 1
stats=$(find "$build/obj" -maxdepth 1 -name '*__stats.txt' | head -n 1)
# With hierarchical blocks the block runs of Verilator sit in the _hier makefile
makefile=$(find "$build/obj" -maxdepth 1 -name 'V*_hier.mk' | head -n 1)
[[ -n $makefile ]] || makefile=$(find "$build/obj" -maxdepth 1 -name 'V*.mk' ! -name '*_classes.mk' | head -n 1)
[[ -n $stats && -n $makefile ]] || { echo "$label: no makefile or statistics in $build/obj"; exit 1; }
echo "$label: verilator $(awk '/Elapsed time \(sec\), TOTAL/ { print int($NF) }' "$stats") s," \
  "its own peak $(awk '/Peak Memory Usage/ { print $NF }' "$stats") MB," \
  "parse $(awk '/Memory current \(MB\), 001_cells/ { print int($NF) }' "$stats") MB," \
  "$(find "$build/obj" -name '*.cpp' | wc -l) C++ files"

# COMPILE
echo "$label: compile with $compile_jobs jobs at $optimization, $((share / 1024)) MB a process"
run_step compile "$share" "$build/compile.log" make -C "$build/obj" -f "$(basename "$makefile")" -j "$compile_jobs" \
  OPT_FAST="$optimization" OPT_SLOW="$optimization" OPT_GLOBAL="$optimization" || exit 1
