#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-build/formal}")
jobs=${JOBS:-2}
seed=${SEED:-1}
export TMPDIR=/tmp
mkdir -p "$build"
status=0

# A missing tool fails the run rather than skipping its proofs
for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla verilator; do
  if ! command -v "$tool" > /dev/null; then
    echo "FORMAL tools FAIL (missing $tool)"
    exit 1
  fi
done

shopt -s nullglob
proofs=("$root"/formal/*/*.sby)
if [[ ${#proofs[@]} -eq 0 ]]; then
  echo "FORMAL none FAIL (no .sby file under formal/)"
  exit 1
fi

# Source files of a proof, as listed in its [files] section
sources() {
  awk '/^\[/ { in_files = ($0 == "[files]"); next } in_files && NF { print $1 }' "$1"
}

# PROOFS
# The proofs run side by side, FORMAL_JOBS at a time, and report in file order.
prove() {
  local sby=$1 dir name mode depth log limit rc result kind start=$SECONDS
  dir=$(dirname "$sby")
  name=$(basename "$sby" .sby)
  mode=$(awk '$1 == "mode" { print $2 }' "$sby")
  depth=$(awk '$1 == "depth" { print $2 }' "$sby")
  log=$build/$name.log

  # A proof may ask for more than 600 s with the timeout option of its .sby file
  limit=$(awk '$1 == "timeout" { print $2 + 60 }' "$sby")

  (cd "$dir" && timeout "${limit:-600}" sby -f -d "$build/$name" "$name.sby") > "$log" 2>&1 < /dev/null
  rc=$?
  result=$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$log" | tail -n 1)
  [[ -n $result ]] || result=MISSING
  [[ $rc -eq 124 ]] && result=TIMEOUT

  case $mode in
    prove) kind="k-induction, depth $depth" ;;
    bmc) kind="bmc, depth $depth" ;;
    *) kind="mode ${mode:-unset}, depth ${depth:-unset}" ;;
  esac
  echo "FORMAL $name $result ($kind, $((SECONDS - start)) s)" > "$build/$name.result"
}

proof_jobs=${FORMAL_JOBS:-2}
for sby in "${proofs[@]}"; do
  rm -f "$build/$(basename "$sby" .sby).result"
  while [[ $(jobs -rp | wc -l) -ge $proof_jobs ]]; do
    wait -n
  done
  prove "$sby" &
done
wait

for sby in "${proofs[@]}"; do
  name=$(basename "$sby" .sby)
  if [[ -f $build/$name.result ]]; then
    line=$(cat "$build/$name.result")
  else
    line="FORMAL $name MISSING (no result written)"
  fi
  echo "$line"
  [[ $line == "FORMAL $name PASS "* ]] || status=1
done

# SIMULATION OF THE SAME PROPERTIES
for bench in "$root"/formal/*/tb_*.sv; do
  dir=$(dirname "$bench")
  name=$(basename "$dir")
  top=$(basename "$bench" .sv)
  work=$build/sim_$name
  mkdir -p "$work"
  files=()
  while read -r file; do
    files+=("$dir/$file")
  done < <(sources "$dir/$name.sby")

  if ! verilator --binary -j "$jobs" --assert --timing -Wno-fatal -Mdir "$work/obj" -o "$top" \
    "${files[@]}" "$bench" --top-module "$top" > "$work/build.log" 2>&1 < /dev/null; then
    echo "SIM $name FAIL (build failed, see $work/build.log)"
    status=1
    continue
  fi

  timeout 600 "$work/obj/$top" +seed="$seed" > "$work/run.log" 2>&1 < /dev/null
  rc=$?
  line=$(grep -E '^RESULT [^ ]+ (PASS|FAIL)' "$work/run.log" | tail -n 1)
  if [[ $rc -ne 0 ]] || grep -qE '^%Error|Assertion failed' "$work/run.log"; then
    echo "SIM $name FAIL (exit $rc or assertion, see $work/run.log)"
    status=1
  elif [[ -z $line ]]; then
    echo "SIM $name FAIL (no RESULT line in $work/run.log)"
    status=1
  else
    echo "SIM $name ${line#RESULT * }"
    [[ $line == *" PASS"* ]] || status=1
  fi
done

exit $status
