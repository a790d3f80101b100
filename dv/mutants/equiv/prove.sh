#!/usr/bin/env bash
# usage: dv/mutants/equiv/prove.sh [ID...]
set -euo pipefail
cd "$(dirname "$0")/../../.."
repo=$PWD
table=dv/mutants/mutants.tsv
mkdir -p build/equiv
status=0
ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(basename -s .sby dv/mutants/equiv/*.sby)
for id in "${ids[@]}"; do
  [ -f "dv/mutants/equiv/$id.sby" ] || { echo "$id: no miter"; status=1; continue; }
  file=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$table")
  module=$(basename "$file" .sv)

  # the mutant is the table row applied to a copy of the file, renamed to <module>_mutant
  awk -F'\t' -v id="$id" '$1 == id { print $3; print $7; print $8 }' "$table" | {
    read -r line
    IFS= read -r old
    IFS= read -r new
    sed -n "${line}p" "$file" | grep -qF -- "$old" || { echo "$id: line gone"; exit 1; }
    OLD=$old NEW=$new awk -v target="$line" -v module="$module" '
      NR == target {
        at = index($0, ENVIRON["OLD"])
        $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
      }
      $0 ~ "^module " module "($|[ #(])" { $0 = "module " module "_mutant" substr($0, length(module) + 8) }
      1' "$file" >"build/equiv/${module}_mutant.sv"
  }
  start=$SECONDS
  # a miter with tasks passes when every task passes
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$/d;p}' "dv/mutants/equiv/$id.sby")
  : >"build/equiv/$id.log"
  for task in ${tasks:-""}; do
    (cd dv/mutants/equiv && sby -f -d "$repo/build/equiv/$id${task:+_$task}" "$id.sby" $task) \
      >>"build/equiv/$id.log" 2>&1 || true
  done
  result=$(grep -o 'DONE ([A-Z]*' "build/equiv/$id.log" | cut -c7- | sort -u | paste -sd/ || echo "no result")
  runs=$(set -- ${tasks:-""}; echo $#)
  [ "$result" != PASS ] || [ "$(grep -c 'DONE (PASS' "build/equiv/$id.log")" -eq "$runs" ] || result="no result"
  echo "$id: ${result:-no result} ($((SECONDS - start)) s)"
  [ "$result" = PASS ] || status=1
done
exit $status
