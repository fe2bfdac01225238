#!/usr/bin/env bash
# =============================================================================
# run_seeds.sh : run one simulation binary on each listed seed
# =============================================================================
set -u
sim=$1 seeds=$2 out=$3 args=$4
pass=0 fail=0
[ -x "$sim" ] || { echo "FAIL $(basename "$out"): no binary $sim"; echo "0 1" > "$out.count"; exit 1; }
# With COVERAGE set, each run writes its own coverage file and must leave it.
for seed in $(grep -v '^#' "$seeds" 2>/dev/null || echo 1); do
  log="$out.seed$seed.log" dat="$out.seed$seed.dat" cov=()
  [ -n "${COVERAGE:-}" ] && cov=(+verilator+coverage+file+"$dat") && rm -f "$dat"
  # A run passes only if it exits 0, prints PASS and reports no error.
  if { timeout 1200 "$sim" $args "${cov[@]}" +verilator+seed+"$seed" +seed="$seed" > "$log" 2>&1 \
       || { [ $? -eq 124 ] && echo "TIMEOUT after 1200 s" >> "$log"; false; }; } \
     && grep -q "PASS" "$log" && ! grep -q "^%Error\|FAIL\|Assertion failed" "$log" \
     && { [ -z "${COVERAGE:-}" ] || [ -s "$dat" ]; }; then
    pass=$((pass + 1)); echo "PASS $(basename "$out") seed $seed"
  else
    fail=$((fail + 1)); echo "FAIL $(basename "$out") seed $seed (log $log)"
    # A wall-clock limit is not the testbench's own verdict, so say so
    grep -q "^TIMEOUT" "$log" 2>/dev/null && echo "TIMEOUT $(basename "$out") seed $seed"
  fi
done
echo "$pass $fail" > "$out.count"
[ "$fail" -eq 0 ]
