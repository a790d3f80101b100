#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID... | clean]
# MUTANT_TEST, when set, replaces the tests of the table for every ID
set -euo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD
table=dv/mutants/mutants.tsv
root=${MUTANT_ROOT:-build/mutants}
jobs=${MUTANT_JOBS:-4}
threads=${MUTANT_THREADS:-2}
limit=${MUTANT_TIMEOUT:-1200}
export SPIKE=${SPIKE:-$repo/.venv/bin/spike}
export MUTANT_THREADS=$threads
source=$root/source
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$threads")
mkdir -p "$root"

field() { awk -F'\t' -v id="$1" -v col="$2" '$1 == id { print $col }' "$table"; }

# build one test in the current copy
build() {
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
      make --no-print-directory OBJ=obj HARNESS_JOBS="$threads" obj/nfe_harness sw harness-cases ;;
    tb-*)
      make --no-print-directory BUILD=build \
        TB_VFLAGS="--timing --assert -Wno-fatal -Wno-lint -Wno-style -j $threads" "tb-build-${1#tb-}" ;;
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

# one mutant in its own copy, "clean" runs every test unmodified
mutate_and_test() {
  local id=$1 dir=$root/$1 file line old new tests start=$SECONDS
  rm -rf "$dir"
  cp -a "$source" "$dir"
  if [ "$id" = clean ]; then
    tests=$(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $9 }' "$table" | tr ';' '\n' | sed 's/^ *//' | sort -u | paste -sd';')
  else
    file=$(field "$id" 2)
    line=$(field "$id" 3)
    old=$(field "$id" 7)
    new=$(field "$id" 8)
    tests=${MUTANT_TEST:-$(field "$id" 9)}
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
  printf '%s\t%s\t%ss\n' "$id" "$(cat "$dir/result")" "$((SECONDS - start))" | tee "$dir/line"

  # the logs stay, the builds of a finished row would fill the disk
  rm -rf "$dir/obj" "$dir/build" "$dir"/obj_* "$dir"/build_*
}

# every mutant starts from one snapshot, so edits made during the run do not reach it
rm -rf "$source"
mkdir -p "$source"
tar -C "$repo" --exclude=./build --exclude='./build_*' --exclude=./obj --exclude='./obj_*' --exclude=./.git \
  --exclude=./.venv -cf - . | tar -C "$source" -xf -

ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $1 }' "$table")
for id in "${ids[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  mutate_and_test "$id" &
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
