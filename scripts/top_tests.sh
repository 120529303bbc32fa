#!/usr/bin/env bash
set -euo pipefail

grep -hoE '^\s*"[a-z0-9_]+"\s*:' dv/tests/top/*.svh 2>/dev/null \
  | tr -d ' \t":' | sort -u
