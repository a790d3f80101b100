#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
build="${1:-build/model}"
case "$build" in
  /*) ;;
  *) build="$root/$build" ;;
esac
mkdir -p "$build"

status=0
for model in nfe_incl_msg nfe_incl_pipe; do
  rumur --quiet --output "$build/$model.c" "$root/dv/model/$model.m"
  cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread

  start=$(date +%s)
  if "$build/$model" > "$build/$model.log" 2>&1; then
    result=0
  else
    result=$?
  fi
  seconds=$(( $(date +%s) - start ))

  # the verifier exits 0 on some failures, so the summary must say so too
  explored=$(grep -E '^[[:space:]]+[0-9]+ states,' "$build/$model.log" | tail -n 1 | sed 's/^[[:space:]]*//' || true)
  if [ "$result" -eq 0 ] && grep -q 'No error found' "$build/$model.log"; then
    echo "$model: pass, $explored wall ${seconds}s"
  else
    echo "$model: FAIL (exit $result), $explored wall ${seconds}s, see $build/$model.log"
    grep -A 3 'error trace for' "$build/$model.log" || true
    status=1
  fi
done
exit "$status"
