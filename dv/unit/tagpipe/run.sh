#!/usr/bin/env bash
# With DORL_SIM_ONLY=1 (mutant runs) only the full size runs, a build failure exits 3 and the first failing run exits 1.
# UNIT_SIZES picks the sizes (full, pnr or both), and UNIT_FIRST names a test that runs ahead of the others.
set -u

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
cd "$root" || exit 1

jobs=${JOBS:-2}
build=${DORL_TAG_BUILD:-build/tag}
directed="init basic victim park maint hazard fill flip stuck isolation scan arb"
sources=(
  rtl/pkg/dorl_pkg.sv
  dv/lib/dorl_ram_fault_pkg.sv
  rtl/ecc/dorl_secded_pkg.sv
  rtl/ecc/dorl_secded_enc.sv
  rtl/ecc/dorl_secded_fix.sv
  rtl/lib/dorl_ram_sp.sv
  rtl/lib/dorl_ram_1r1w.sv
  rtl/slice/dorl_part_count.sv
  rtl/slice/dorl_part.sv
  rtl/slice/dorl_tagpipe_cmp.sv
  rtl/slice/dorl_tagpipe_repair.sv
  rtl/slice/dorl_tagpipe_in.sv
  rtl/slice/dorl_tagpipe_scan.sv
  rtl/slice/dorl_tagpipe_out.sv
  rtl/slice/dorl_tagpipe.sv
  dv/unit/tagpipe/tb_tagpipe.sv
  dv/unit/tagpipe/tb_fault.cpp
)

passed=0
failed=0

run_size() {
  local size=$1
  local random_seeds=$2
  local dir=$build/$size
  local defines=""
  [ "$size" = pnr ] && defines="+define+DORL_PNR"

  mkdir -p "$dir"
  mkdir -p build/cover/tagpipe
  # functions stay out of line, as in the tracker testbench build
  if ! verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style --coverage-line \
      -fno-inline-funcs -Wno-IMPURE $defines +define+DORL_ASSERT_ON +define+DORL_RAM_FAULTS -Irtl/lib \
      --x-assign unique --x-initial unique --build-jobs "$jobs" \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      -Mdir "$dir/obj" --top-module tb_tagpipe -o ../Vtb_tagpipe \
      "${sources[@]}" > "$dir/build.log" 2>&1; then
    echo "$size: build failed, see $dir/build.log"
    [ "${DORL_SIM_ONLY:-0}" = 1 ] && exit 3
    failed=$((failed + 1))
    return
  fi

  local runs=()
  for test in $directed; do
    runs+=("$test 1")
  done
  for seed in $random_seeds; do
    runs+=("random $seed" "random_flip $seed" "reset_mid $seed")
  done
  local first=() others=() run
  for run in "${runs[@]}"; do
    if [ "${run% *}" = "${UNIT_FIRST:-}" ]; then
      first+=("$run")
    else
      others+=("$run")
    fi
  done
  runs=("${first[@]}" "${others[@]}")

  for run in "${runs[@]}"; do
    set -- $run
    local log=$dir/$1_$2.log
    timeout 120 "$dir/Vtb_tagpipe" +test="$1" +seed="$2" +verilator+rand+reset+2 \
      +verilator+seed+"$2" +verilator+coverage+file+"build/cover/tagpipe/${size}_$1_$2.dat" > "$log" 2>&1
    if grep -q "^TEST $1 PASS" "$log"; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      echo "$size $1 seed $2 failed, see $log"
      # a mutant run needs only its first failing run
      [ "${DORL_SIM_ONLY:-0}" = 1 ] && exit 1
    fi
  done
}

if [ "${DORL_SIM_ONLY:-0}" = 1 ]; then
  run_size full "1 2"
else
  for size in ${UNIT_SIZES:-full pnr}; do
    case $size in
      full) run_size full "1 2 3" ;;
      pnr) run_size pnr "1 2" ;;
      *)
        echo "unknown size $size"
        failed=$((failed + 1))
        ;;
    esac
  done
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
