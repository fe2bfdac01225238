#!/usr/bin/env bash
# =============================================================================
# run.sh : formal jobs and property simulations, with a summary
# =============================================================================
# Usage: run.sh <build dir> <verilator> <job>...
# A job is either <file>.sby:<task> or sim:<testbench top>:<file list>.
set -u
build=$1
verilator=$2
shift 2
mkdir -p "$build"

# Launch the jobs in the background, at most FORMAL_PARALLEL at once
parallel=${FORMAL_PARALLEL:-4}
names=()
for job in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  case $job in
    sim:*)
      IFS=: read -r _ top list <<< "$job"
      name=$top
      (
        start=$(date +%s)
        $verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          -CFLAGS -O1 --top-module "$top" --Mdir "$build/$name" -o sim \
          $(cat "$list") > "$build/$name.log" 2>&1 &&
          for seed in 1 7 42; do
            "$build/$name/sim" +seed=$seed || exit 1
          done >> "$build/$name.log" 2>&1
        echo $? > "$build/$name.rc"
        echo $(($(date +%s) - start)) > "$build/$name.time"
      ) &
      ;;
    *)
      sby=${job%%:*}
      task=${job##*:}
      name=$(basename "$sby" .sby)_$task
      (
        start=$(date +%s)
        sby -f -d "$build/$name" "$sby" "$task" > "$build/$name.log" 2>&1
        echo $? > "$build/$name.rc"
        echo $(($(date +%s) - start)) > "$build/$name.time"
      ) &
      ;;
  esac
  names+=("$name")
done
wait

# Summary
pass=0
fail=0
for name in "${names[@]}"; do
  rc=$(cat "$build/$name.rc" 2>/dev/null || echo missing)
  seconds=$(cat "$build/$name.time" 2>/dev/null)
  if [ "$rc" = 0 ]; then
    pass=$((pass + 1))
    printf "%-40s pass %s\n" "$name" "${seconds:+${seconds} s}"
  else
    fail=$((fail + 1))
    printf "%-40s FAIL (rc %s, see %s)\n" "$name" "$rc" "$build/$name.log"
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
