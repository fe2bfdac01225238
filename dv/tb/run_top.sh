#!/usr/bin/env bash
# =============================================================================
# run_top.sh : run one top-level test, or judge the whole list
# =============================================================================
# run_top.sh run <binary> <results> <test> <cycle limit> <seed> <run arguments>
# run_top.sh verdict <results> <test list>
set -u
known=dv/tb/known_fail.list

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# With COVERAGE set, each run writes its own coverage file and must leave it,
# because parallel runs would otherwise share the default coverage.dat.
if [ "$1" = run ]; then
  sim=$2 results=$3 name=$4 limit=$5 seed=$6 args=$7
  log=$results/top-$name.seed$seed.log
  dat=$results/top-$name.seed$seed.dat cov=()
  [ -n "${COVERAGE:-}" ] && cov=(+verilator+coverage+file+"$dat") && rm -f "$dat"
  rm -f "$results/top-$name.seed$seed.ok"
  if [ ! -x "$sim" ]; then
    echo "no binary $sim" > "$log"
  elif timeout 900 "$sim" $args "${cov[@]}" +verilator+seed+"$seed" +seed="$seed" +test="$name" \
         +max_cycles="$limit" > "$log" 2>&1 \
       && grep -q "^PASS $name" "$log" \
       && ! grep -q "^ERROR\|^FAIL\|%Error\|%Fatal\|Assertion failed" "$log" \
       && { [ -z "${COVERAGE:-}" ] || [ -s "$dat" ]; }; then
    touch "$results/top-$name.seed$seed.ok"
  fi
  if [ -f "$results/top-$name.seed$seed.ok" ]; then echo "PASS top-$name seed $seed"
  else echo "FAIL top-$name seed $seed (log $log)"; fi
  exit 0
fi

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
# Counts per test, and the verdict against the known failures. A run that
# left no mark counts as failed.
results=$2 list=$3
total_pass=0 total_fail=0 unexpected=0

# A failed run of a listed test is known only when it ran to its summary, no
# assertion fired and every ERROR line ends with the word the list names for
# the failing check. Any other error in the run makes the failure unexpected.
# The final $fatal of a failed test also prints a "Verilog $stop" error.
known_run() {
  local log=$1 name=$2 check=$3
  [ -f "$log" ] && grep -q "^SUMMARY \[$name\]" "$log" || return 1
  ! grep "%Error" "$log" | grep -qv 'Verilog \$stop$' || return 1
  ! grep "%Fatal" "$log" | grep -qv "test $name failed$" || return 1
  grep -q "^ERROR" "$log" || return 1
  ! grep "^ERROR" "$log" | grep -qv -- "$check\$"
}

while read -r name _ _ seeds; do
  pass=0 fail=0
  for seed in $seeds; do
    if [ -f "$results/top-$name.seed$seed.ok" ]; then pass=$((pass + 1)); else fail=$((fail + 1)); fi
  done
  echo "$pass $fail" > "$results/top-$name.count"
  total_pass=$((total_pass + pass)); total_fail=$((total_fail + fail))
  if [ "$fail" -gt 0 ]; then
    check=$(awk -v name="$name" '$1 == name { print $2; exit }' "$known" 2>/dev/null)
    listed=1
    [ -n "$check" ] || listed=0
    for seed in $seeds; do
      [ -f "$results/top-$name.seed$seed.ok" ] && continue
      known_run "$results/top-$name.seed$seed.log" "$name" "$check" || listed=0
    done
    if [ "$listed" -eq 1 ]; then echo "known failure: top-$name (check $check)"
    else unexpected=$((unexpected + 1)); echo "unexpected failure: top-$name"; fi
  fi
done < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
echo "$total_pass $unexpected" > "$results/top.count"
echo "top: $total_pass passed, $total_fail failed"
[ "$unexpected" -eq 0 ]
