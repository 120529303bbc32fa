#!/usr/bin/env bash
set -euo pipefail

results=$1
known=${2:-/dev/null}
passed=0
failed=0
unexpected=0

shopt -s nullglob
files=("$results"/*.txt)
if [[ ${#files[@]} -eq 0 ]]; then
  echo "no results in $results"
  echo "0 passed, 1 failed"
  exit 1
fi

while read -r _ name verdict rest; do
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    printf 'PASS  %s\n' "$name"
    continue
  fi
  failed=$((failed + 1))
  if [[ -f $known ]] && grep -qE "^$name( |$)" "$known"; then
    printf 'FAIL  %s %s (known issue)\n' "$name" "$rest"
  else
    unexpected=$((unexpected + 1))
    printf 'FAIL  %s %s\n' "$name" "$rest"
  fi
done < <(cat "${files[@]}" | grep -E '^RESULT ' | sort -k2,2)

echo "$passed passed, $failed failed"
[[ $unexpected -eq 0 ]]
