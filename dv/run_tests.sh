#!/usr/bin/env bash
# usage: dv/run_tests.sh OBJ BUILD [all|top|soak]
set -u
obj=${1:-obj}
build=${2:-build}
scope=${3:-all}
jobs=${JOBS:-$(nproc)}
# processor seconds, not wall clock, so that a loaded machine cannot reach it
cpu_limit=${CPU_LIMIT:-900}
known=dv/tests/known_failing.txt
runs="$build/runs"
rm -rf "$runs"
mkdir -p "$runs"

# one job per line: name, then the command
{
  if [ "$scope" = all ]; then
    for unit in tb-ftq tb-icache tb-decode tb-uoc tb-prim tb-bpu tb-sklansky tb-directed tb-succ pred-model-tests; do
      printf '%s\tmake --no-print-directory -s %s BUILD=%s\n' "$unit" "$unit" "$build"
    done
    printf 'tb-uoc-replace\tmake --no-print-directory -s tb-uoc-replace BUILD=%s TB_UOC_REPLACE_SETS="64 16"\n' "$build"
    lists=dv/tests/cases/top_runs.txt
  elif [ "$scope" = soak ]; then
    lists=dv/tests/cases/soak_runs.txt
  else
    lists=dv/tests/cases/sweep_runs.txt
  fi
  cat $lists | grep -vE '^(#|$)' | while IFS= read -r line; do
    printf '%s\tulimit -S -t %s && %s/nfe_harness %s\n' "$line" "$cpu_limit" "$obj" "$line"
  done
} >"$runs/jobs.tsv"

run_job() {
  local index=$1 name=$2 command=$3 dir=$4 start=$SECONDS
  bash -c "$command" >"$dir/$index.log" 2>&1
  echo "$? $((SECONDS - start))" >"$dir/$index.status"
}
export -f run_job

# the bench binaries first, in one parallel make; a bench that does not build fails in its own job
if [ "$scope" = all ]; then
  make --no-print-directory -k -j "$jobs" BUILD="$build" tb-builds >"$runs/tb-builds.log" 2>&1
fi

# the benches run longest, so they start first
index=0
while IFS=$'\t' read -r name command; do
  index=$((index + 1))
  printf '%s\0%s\0%s\0' "$index" "$name" "$command"
done <"$runs/jobs.tsv" | xargs -0 -n 3 -P "$jobs" bash -c 'run_job "$1" "$2" "$3" '"$runs" _

passed=0
failed=0
known_failed=0
index=0
while IFS=$'\t' read -r name command; do
  index=$((index + 1))
  read -r status seconds <"$runs/$index.status" 2>/dev/null || { status=missing; seconds=0; }
  # the harness stops itself at its cycle limit, and 152 is the processor-time limit
  [ "$status" = 152 ] && status="152, processor time limit"
  if [ "$status" = 0 ]; then
    echo "PASS $name ($seconds s)"
    passed=$((passed + 1))
  elif [ -f "$known" ] && grep -qxF -- "$name" "$known"; then
    echo "KNOWN-FAIL $name ($runs/$index.log)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $name ($runs/$index.log, status $status)"
    tail -n 5 "$runs/$index.log" | sed 's/^/  /'
    failed=$((failed + 1))
  fi
done <"$runs/jobs.tsv"

echo "known failing: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
