#!/usr/bin/env bash
# usage: dv/run_tests.sh OBJ BUILD [top]
set -u
obj=${1:-obj}
build=${2:-build}
scope=${3:-all}
cases=dv/tests/cases
known=dv/tests/known_failing.txt
mkdir -p "$build/runs"
passed=0
failed=0
known_failed=0

is_known() {
  [ -f "$known" ] && grep -qxF -- "$1" "$known"
}

record() {
  local name=$1 status=$2 log=$3
  if [ "$status" -eq 0 ]; then
    echo "PASS $name"
    passed=$((passed + 1))
  elif is_known "$name"; then
    echo "KNOWN-FAIL $name ($log)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $name ($log)"
    tail -n 5 "$log" | sed 's/^/  /'
    failed=$((failed + 1))
  fi
}

if [ "$scope" = all ]; then
  for unit in tb-ftq tb-icache tb-decode; do
    log="$build/runs/$unit.log"
    make --no-print-directory -s "$unit" BUILD="$build" >"$log" 2>&1
    record "$unit" $? "$log"
  done
fi

list="$cases/top_runs.txt"
[ "$scope" = top ] && list="$cases/sweep_runs.txt"
index=0
while IFS= read -r line; do
  case "$line" in "" | "#"*) continue ;; esac
  index=$((index + 1))
  log="$build/runs/top_$index.log"
  timeout 900 "$obj/nfe_harness" $line >"$log" 2>&1
  record "$line" $? "$log"
done <"$list"

echo "known failing: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
