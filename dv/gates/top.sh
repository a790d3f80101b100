#!/usr/bin/env bash
# one harness run on the netlist; writes one PASS or FAIL line to GATES_RESULT
set -u
result=$GATES_RESULT
log=$GATES_LOG

/usr/bin/time -v -o "$log.time" nice "$GATES_HARNESS" "$@" >"$log" 2>&1
status=$?
time=$(awk -F': ' '/Elapsed/ { print $2 }' "$log.time")
grep -E '^(program|cycles|committed|micro-ops per cycle|branch MPKI|AXI reads)' "$log"
if [ $status -eq 0 ] && tail -n 1 "$log" | grep -qx PASS; then
  echo "gates top: PASS, $* ($time)" | tee "$result"
  exit 0
fi
reason=$(grep -m1 '^FAIL' "$log")
echo "gates top: FAIL, $* (exit $status, ${reason:-no result line}, see $log)" | tee "$result"
exit 1
