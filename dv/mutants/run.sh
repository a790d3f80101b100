#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID... | clean]
# MUTANT_TEST, when set, replaces the tests of the table for every ID
set -euo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD
table=dv/mutants/mutants.tsv
jobs=${MUTANT_JOBS:-4}
threads=${MUTANT_THREADS:-2}
limit=${MUTANT_TIMEOUT:-1200}
export SPIKE=${SPIKE:-$repo/.venv/bin/spike}
export MUTANT_THREADS=$threads
mkdir -p "${MUTANT_ROOT:-build/mutants}"
root=$(cd "${MUTANT_ROOT:-build/mutants}" && pwd)
source=$root/source

# compiler cache, filled by unmutated seed builds. Paths are taken relative to the copy and
# every included file is hashed by content, so a hit does not depend on the copy. The sloppiness
# lets ccache handle the precompiled header and the headers that Verilator writes just before
# the compile.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$root/ccache CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
else
  echo "ccache not found, every mutant compiles its tests in full"
fi

field() { awk -F'\t' -v id="$1" -v col="$2" '$1 == id { print $col }' "$table"; }

# build one test in the current copy, with groups=0 one generated file per compile
build() {
  local vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$threads")
  vflags+=(${groups:+--output-groups "$groups"})
  local tb_vflags="--timing --assert -Wno-fatal -Wno-lint -Wno-style -j $threads${groups:+ --output-groups $groups}"
  case $1 in
    bpu-tb)
      verilator "${vflags[@]}" --top-module nfe_bpu_tb -Mdir obj/bpu -f dv/tb/bpu/nfe_bpu_tb.f ;;
    sklansky-tb)
      verilator "${vflags[@]}" --top-module tb_nfe_sklansky_add -Mdir obj/sklansky \
        rtl/common/nfe_sklansky_add.sv dv/tb/sklansky/tb_nfe_sklansky_add.sv ;;
    ftq-smoke)
      verilator "${vflags[@]}" --top-module nfe_ftq_smoke_tb -Mdir obj/ftq_smoke rtl/pkg/nfe_pkg.sv rtl/if/*.sv \
        -f rtl/common.f -f rtl/ftq.f -f rtl/ctrl.f dv/checkers/nfe_ftq_chk.sv dv/checkers/nfe_ctrl_chk.sv \
        dv/tb/ftq_smoke/nfe_ftq_smoke_tb.sv ;;
    fetch-smoke)
      verilator "${vflags[@]}" --top-module nfe_fetch_smoke_tb -Mdir obj/fetch_smoke rtl/pkg/nfe_pkg.sv rtl/if/*.sv \
        -f rtl/common.f -f rtl/fetch.f dv/checkers/nfe_icache_chk.sv dv/checkers/nfe_itlb_chk.sv \
        dv/tb/fetch_smoke/nfe_fetch_smoke_tb.sv ;;
    decode-smoke)
      verilator "${vflags[@]}" --top-module tb_nfe_decode_smoke -Mdir obj/decode_smoke -CFLAGS "-O1 -I$PWD/dv/harness" \
        rtl/pkg/nfe_pkg.sv rtl/if/*.sv -f rtl/common.f -f rtl/decode.f -f rtl/uopq.f dv/checkers/nfe_align_chk.sv \
        dv/checkers/nfe_decode_chk.sv dv/checkers/nfe_uopq_chk.sv dv/tb/decode_smoke/tb_nfe_decode_smoke.sv \
        "$PWD/dv/tb/decode_smoke/decode_smoke_dpi.cpp" "$PWD/dv/harness/ref_decoder.cpp" ;;
    case)
      verilator "${vflags[@]}" --top-module "$2" -Mdir "obj/$2" -f rtl/nfe.f "dv/tb/directed/$2.sv" ;;
    harness)
      make --no-print-directory OBJ=obj HARNESS_JOBS="$threads" HARNESS_GROUPS="${groups:-}" \
        HARNESS_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" obj/nfe_harness sw harness-cases ;;
    tb-*) make --no-print-directory BUILD=build TB_VFLAGS="$tb_vflags" "tb-build-${1#tb-}" "${@:2}" ;;
    *) echo "unknown test $1"; return 1 ;;
  esac
}

# run one test, the make targets build and run in one step
run() {
  local kind=$1
  shift
  case $kind in
    bpu-tb) obj/bpu/Vnfe_bpu_tb ;;
    sklansky-tb) obj/sklansky/Vtb_nfe_sklansky_add ;;
    ftq-smoke) obj/ftq_smoke/Vnfe_ftq_smoke_tb ;;
    fetch-smoke) obj/fetch_smoke/Vnfe_fetch_smoke_tb +verilator+seed+1 +verilator+rand+reset+2 ;;
    decode-smoke) for seed in 1 2 3; do obj/decode_smoke/Vtb_nfe_decode_smoke +seed="$seed" || return 1; done ;;
    case) "obj/$1/V$1" ;;
    harness) obj/nfe_harness "$@" ;;
    tb-*)
      make --no-print-directory BUILD=build \
        TB_VFLAGS="--timing --assert -Wno-fatal -Wno-lint -Wno-style -j $MUTANT_THREADS" "$kind" "$@" ;;
  esac
}

# tests of one row, separated by semicolons, "clean" has every test of the table
tests_of() {
  if [ "$1" = clean ]; then
    awk -F'\t' '$1 ~ /^[0-9]+$/ { print $9 }' "$table" | tr ';' '\n' | sed 's/^ *//' | sort -u | paste -sd';'
  else
    echo "${MUTANT_TEST:-$(field "$1" 9)}"
  fi
}

# builds of one test, each written as a test that makes that build alone
needs() {
  local kind=$1 variable sets word
  shift
  case $kind in
    case) echo "case $1" ;;
    tb-uoc | tb-uoc-replace)
      variable=TB_UOC_SETS
      sets="64 16"
      [ "$kind" = tb-uoc ] || { variable=TB_UOC_REPLACE_SETS; sets=64; }
      for word in "$@"; do [ "${word%%=*}" != "$variable" ] || sets=${word#*=}; done
      for word in $sets; do echo "tb-uoc TB_UOC_SETS=$word"; done ;;
    *) echo "$kind" ;;
  esac
}

seeded() {
  local name
  while IFS= read -r name; do [ "${users[$name]:-0}" -ge 2 ] || return 1; done < <(needs "$@")
}

row_needs() {
  local list test words
  IFS=';' read -ra list <<<"$(tests_of "$1")"
  for test in "${list[@]}"; do
    read -ra words <<<"$test"
    needs "${words[@]}"
  done | sort -u
}

# rough processor seconds of a full build of each kind of test
weight() {
  case $1 in
    harness) echo 130 ;;
    tb-icache | decode-smoke) echo 100 ;;
    tb-uoc* | fetch-smoke) echo 60 ;;
    tb-decode | ftq-smoke | bpu-tb) echo 40 ;;
    *) echo 20 ;;
  esac
}

# processor seconds from the output of times, which must run in the shell whose children it
# counts and not in a command substitution
cpu_seconds() {
  awk 'END { split($1, user, /[ms]/); split($2, kernel, /[ms]/)
    printf "%.0f", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' "$1"
}

# unmutated build that several rows share
seed_build() {
  local name=$1 dir=$root/seed_${1// /_} words result=built start=$SECONDS
  rm -rf "$dir"
  cp -a "$source" "$dir"
  read -ra words <<<"$name"
  (cd "$dir" && mkdir -p obj && groups=0 build "${words[@]}") >"$dir/build.log" 2>&1 || result="build error"
  times >"$dir/times"
  printf 'seed %s\t%s\t%ss\t%ss processor\n' "$name" "$result" "$((SECONDS - start))" "$(cpu_seconds "$dir/times")"
  rm -rf "$dir/obj" "$dir/build"
  echo "$result" >"$dir/done"
}

# one mutant in its own copy, "clean" runs every test unmodified
mutate_and_test() {
  local id=$1 dir=$root/$1 file line old new tests start=$SECONDS
  rm -rf "$dir"
  cp -a "$source" "$dir"
  tests=$(tests_of "$id")
  if [ "$id" != clean ]; then
    file=$(field "$id" 2)
    line=$(field "$id" 3)
    old=$(field "$id" 7)
    new=$(field "$id" 8)
    if ! sed -n "${line}p" "$dir/$file" | grep -qF -- "$old"; then
      echo "line gone" >"$dir/result"
    else
      OLD=$old NEW=$new awk -v target="$line" 'NR == target {
        at = index($0, ENVIRON["OLD"])
        $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
      } 1' "$source/$file" >"$dir/$file"
    fi
  fi

  # a row recorded as equivalent is settled by its miter, which needs the unchanged file
  if [ "$id" != clean ] && [ "$(field "$id" 10)" = equivalent ] && [ ! -f "$dir/result" ]; then
    rm -rf "$dir"
    cp -a "$source" "$dir"
    if (cd "$dir" && timeout "$limit" dv/mutants/equiv/prove.sh "$id") >"$dir/proof.log" 2>&1; then
      echo "proved equivalent" >"$dir/result"
    else
      echo "proof failed" >"$dir/result"
    fi
  fi

  if [ ! -f "$dir/result" ]; then
    (
      cd "$dir"
      mkdir -p obj
      IFS=';' read -ra list <<<"$tests"
      outcome=survived
      index=0
      for test in "${list[@]}"; do
        read -ra words <<<"$test"
        index=$((index + 1))
        log=test_$index.log
        # a seeded build compiles each generated file apart, so that it can hit the cache
        if seeded "${words[@]}"; then groups=0; else groups=; fi
        build "${words[@]}" >>build.log 2>&1 || { echo "build error" >result; exit; }
        code=0
        timeout "$limit" bash -c "$(declare -f run); run \"\$@\"" run "${words[@]}" >"$log" 2>&1 || code=$?
        if grep -qE 'does not build|do not build' "$log"; then echo "build error" >result; exit; fi
        if [ "$code" -eq 124 ]; then echo timeout >result; exit; fi
        if [ "$code" -ne 0 ] || grep -qE '^(FAIL|%Error|%Fatal)' "$log"; then
          [ "$outcome" = survived ] && outcome="killed by ${words[*]}" || outcome="$outcome; ${words[*]}"
          [ "$id" = clean ] || break
        fi
      done
      echo "$outcome" >result
    )
  fi
  times >"$dir/times"
  printf '%s\t%s\t%ss\t%ss processor\n' "$id" "$(cat "$dir/result")" "$((SECONDS - start))" \
    "$(cpu_seconds "$dir/times")" | tee "$dir/line"

  # the logs stay, the builds of a finished row would fill the disk
  rm -rf "$dir/obj" "$dir/build" "$dir"/obj_* "$dir"/build_*
}

# every mutant starts from one snapshot, so edits made during the run do not reach it.
# The snapshot is taken from a list of files, since the steps that CI runs beside this
# one add files to the folders that a walk of the tree would read.
rm -rf "$source"
mkdir -p "$source"
if git -C "$repo" rev-parse --is-inside-work-tree >/dev/null 2>&1; then
  git -C "$repo" ls-files -z
else
  find . \( -path ./build -o -path './build_*' -o -path ./obj -o -path './obj_*' -o -path ./.venv \) -prune \
    -o -type f -print0
fi | tar -C "$repo" --null -T - -cf - | tar -C "$source" -xf -

ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $1 }' "$table")

# a build that two or more rows need is seeded, and those rows wait for it
declare -A users=() waits_for=()
for id in "${ids[@]}"; do
  [ "$id" != clean ] && [ "$(field "$id" 10)" != equivalent ] || continue
  while IFS= read -r name; do users[$name]=$((${users[$name]:-0} + 1)); done < <(row_needs "$id")
done
seeds=()
while IFS= read -r name; do
  [ "${users[$name]}" -lt 2 ] || seeds+=("seed:$name")
done < <(for name in "${!users[@]}"; do printf '%s\t%s\n' "$(weight "${name%% *}")" "$name"; done |
  sort -t$'\t' -k1,1nr -k2 | cut -f2)
for id in "${ids[@]}"; do
  [ "$id" != clean ] && [ "$(field "$id" 10)" != equivalent ] || continue
  while IFS= read -r name; do
    [ "${users[$name]}" -lt 2 ] || waits_for[$id]+="$root/seed_${name// /_}/done "
  done < <(row_needs "$id")
done
rm -rf "$root"/seed_*

# proofs first, since row 33 has the longest, then the seeds, then the rows with the heaviest first
proofs=()
rows=()
while IFS=$'\t' read -r _ id; do
  if [ "$(field "$id" 10)" = equivalent ]; then proofs+=("$id"); else rows+=("$id"); fi
done < <(for id in "${ids[@]}"; do
  [ "$id" = clean ] || printf '%s\t%s\n' "$(weight "$(tests_of "$id" | sed 's/[ ;].*//')")" "$id"
done | sort -s -t$'\t' -k1,1nr)
queue=()
[[ " ${ids[*]} " != *" clean "* ]] || queue+=(clean)
queue+=("${proofs[@]}" "${seeds[@]}" "${rows[@]}")

ready() {
  local marker
  for marker in ${waits_for[$1]:-}; do [ -f "$marker" ] || return 1; done
}

while [ ${#queue[@]} -gt 0 ]; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  pick=
  for index in "${!queue[@]}"; do
    if [[ ${queue[$index]} == seed:* ]] || ready "${queue[$index]}"; then
      pick=$index
      break
    fi
  done
  if [ -z "$pick" ]; then
    wait -n || sleep 1
    continue
  fi
  entry=${queue[$pick]}
  queue=("${queue[@]:0:pick}" "${queue[@]:pick+1}")
  case $entry in
    seed:*) seed_build "${entry#seed:}" & ;;
    *) mutate_and_test "$entry" & ;;
  esac
done
wait

# summary
killed=0
proved=0
survived=0
not_run=0
open=0
for id in "${ids[@]}"; do
  result=$(cat "$root/$id/result" 2>/dev/null || echo "no result")
  if [ "$id" = clean ]; then
    [ "$result" = survived ] && echo "clean: every test passes" || { echo "clean: $result"; open=$((open + 1)); }
    continue
  fi
  case $result in
    killed*) killed=$((killed + 1)) ;;
    "proved equivalent") proved=$((proved + 1)) ;;
    "proof failed")
      echo "$id: proof failed, see $root/$id/proof.log"
      open=$((open + 1)) ;;
    survived)
      survived=$((survived + 1))
      status=$(field "$id" 10)
      # a survivor recorded as such in the table is a listed known issue, any other one fails
      if [ "$status" = survived ]; then
        echo "$id: known survivor, listed in the table and the README"
      elif [ "$status" != waived ]; then
        echo "$id: survived"
        open=$((open + 1))
      fi ;;
    *) not_run=$((not_run + 1)) ;;
  esac
done
echo "$killed killed, $proved proved equivalent, $survived survived, $not_run not run"
[ "$open" -eq 0 ] && [ "$not_run" -eq 0 ]
