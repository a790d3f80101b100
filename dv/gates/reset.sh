#!/usr/bin/env bash
# reset from X: compiles the netlist with the cell and macro models in Icarus and runs
# tb_gates_reset; writes one PASS or FAIL line to GATES_RESULT
set -u
dir=$GATES_DIR
result=$GATES_RESULT
mkdir -p "$dir"

figures() {
  awk -F': ' '/Elapsed/ { t = $2 } /Maximum resident/ { m = $2 } END { printf "%s, %.1f GB", t, m / 1048576 }' "$1"
}

fail() {
  echo "gates reset: FAIL, $1" | tee "$result"
  exit 1
}

[ -f "$GATES_NETLIST" ] || fail "no netlist at $GATES_NETLIST"
command -v iverilog >/dev/null && command -v vvp >/dev/null || fail "iverilog or vvp not found"
cells=$(ls "$GATES_CELLS"/*RVT*.v 2>/dev/null)
[ -n "$cells" ] || fail "no RVT cell models in $GATES_CELLS"

# the cell models give three sorry messages for their ifnone timing paths, which are not simulated
limit=$((GATES_MEM_GB * 1048576))
(
  ulimit -v $limit
  exec /usr/bin/time -v -o "$dir/compile.time" nice iverilog -g2012 -o "$dir/tb.vvp" -s tb_gates_reset \
    dv/gates/tb_gates_reset.sv "$GATES_NETLIST" $cells $GATES_MODELS
) >"$dir/compile.log" 2>&1 ||
  fail "iverilog did not compile the netlist within $GATES_MEM_GB GB ($(figures "$dir/compile.time"), see $dir/compile.log)"
grep -v 'sorry: ifnone with an edge-sensitive path' "$dir/compile.log" | grep -qE ': (error|sorry): ' &&
  fail "iverilog reported errors (see $dir/compile.log)"

(
  ulimit -v $limit
  exec /usr/bin/time -v -o "$dir/run.time" nice vvp -n "$dir/tb.vvp" $GATES_ARGS
) >"$dir/run.log" 2>&1 ||
  fail "vvp stopped with an error within $GATES_MEM_GB GB ($(figures "$dir/run.time"), see $dir/run.log)"

summary="compile $(figures "$dir/compile.time"), run $(figures "$dir/run.time")"
line=$(grep -E '^gates reset: (PASS|FAIL)' "$dir/run.log" | tail -n 1)
[ -n "$line" ] || fail "no result line from the bench (see $dir/run.log)"
grep -vE '^gates reset:' "$dir/run.log" | grep -E '^(reset|first|cycle|cycles) ' | head -n 25
echo "$line ($summary)" | tee "$result"
case $line in *PASS*) exit 0 ;; *) exit 1 ;; esac
