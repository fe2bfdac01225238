#!/usr/bin/env bash
# =============================================================================
# run_top.sh : run the top-level tests on their seeds
# =============================================================================
set -u
top=$1 results=$2 args=$3 jobs=${4:-$(nproc)}
list=${TOP_LIST:-dv/tb/tests.list}
known=dv/tb/known_fail.list
mkdir -p "$results"

# One job per test and seed
jobs_file=$results/top-jobs.txt
grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name size limit seeds; do
  for seed in $seeds; do echo "$name $size $limit $seed"; done
done > "$jobs_file"

# With COVERAGE set, each run writes its own coverage file and must leave it,
# because parallel runs would otherwise share the default coverage.dat.
run_one() {
  local name=$1 size=$2 limit=$3 seed=$4 top=$5 results=$6 args=$7
  local sim=$top/$size/sim log=$results/top-$name.seed$seed.log
  local dat=$results/top-$name.seed$seed.dat cov=()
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
}
export -f run_one

while read -r name size limit seed; do
  echo "$name $size $limit $seed $top $results $args"
done < "$jobs_file" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "$5" "${*:6}"'

# Counts per test, and the verdict against the known failures
total_pass=0 total_fail=0 unexpected=0
for name in $(cut -d' ' -f1 "$jobs_file" | sort -u); do
  pass=0 fail=0
  for seed in $(awk -v n="$name" '$1 == n {print $4}' "$jobs_file"); do
    if [ -f "$results/top-$name.seed$seed.ok" ]; then pass=$((pass + 1)); else fail=$((fail + 1)); fi
  done
  echo "$pass $fail" > "$results/top-$name.count"
  total_pass=$((total_pass + pass)); total_fail=$((total_fail + fail))
  if [ "$fail" -gt 0 ]; then
    if grep -q "^$name\b" "$known" 2>/dev/null; then echo "known failure: top-$name"
    else unexpected=$((unexpected + 1)); fi
  fi
done
echo "$total_pass $unexpected" > "$results/top.count"
echo "top: $total_pass passed, $total_fail failed"
[ "$unexpected" -eq 0 ]
