#!/usr/bin/env bash
# =============================================================================
# run_seeds.sh : run a unit testbench on one seed, or count its seeds
# =============================================================================
# run_seeds.sh run <binary> <result prefix> <seed> <run arguments>
# run_seeds.sh count <result prefix> <seed>...
set -u
mode=$1

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# A run passes only if it exits 0, prints PASS and reports no error. With
# COVERAGE set, each run writes its own coverage file and must leave it.
if [ "$mode" = run ]; then
  sim=$2 out=$3 seed=$4 args=$5
  log=$out.seed$seed.log dat=$out.seed$seed.dat cov=()
  [ -n "${COVERAGE:-}" ] && cov=(+verilator+coverage+file+"$dat") && rm -f "$dat"
  rm -f "$out.seed$seed.ok"
  if [ ! -x "$sim" ]; then
    echo "no binary $sim" > "$log"
  elif { timeout 1200 "$sim" $args "${cov[@]}" +verilator+seed+"$seed" +seed="$seed" > "$log" 2>&1 \
         || { [ $? -eq 124 ] && echo "TIMEOUT after 1200 s" >> "$log"; false; }; } \
       && grep -q "PASS" "$log" && ! grep -q "^%Error\|FAIL\|Assertion failed" "$log" \
       && { [ -z "${COVERAGE:-}" ] || [ -s "$dat" ]; }; then
    touch "$out.seed$seed.ok"
  fi
  exit 0
fi

# -----------------------------------------------------------------------------
# Count
# -----------------------------------------------------------------------------
out=$2; shift 2
pass=0 fail=0
for seed in "$@"; do
  log=$out.seed$seed.log
  if [ -f "$out.seed$seed.ok" ]; then
    pass=$((pass + 1)); echo "PASS $(basename "$out") seed $seed"
  else
    fail=$((fail + 1)); echo "FAIL $(basename "$out") seed $seed (log $log)"
    # A wall-clock limit is not the testbench's own verdict, so say so
    grep -q "^TIMEOUT" "$log" 2>/dev/null && echo "TIMEOUT $(basename "$out") seed $seed"
  fi
done
echo "$pass $fail" > "$out.count"
[ "$fail" -eq 0 ]
