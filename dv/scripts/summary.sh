#!/usr/bin/env bash
# =============================================================================
# summary.sh : add up pass and fail counts of the runs named
# =============================================================================
set -u
dir=$1; shift
pass=0 fail=0
for name in "$@"; do
  if [ -f "$dir/$name.count" ]; then
    read -r p f < "$dir/$name.count"; pass=$((pass + p)); fail=$((fail + f))
  else
    echo "missing result for $name"; fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
