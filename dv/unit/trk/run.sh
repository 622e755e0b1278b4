#!/usr/bin/env bash
# usage: dv/unit/trk/run.sh
# Exits 0 when every run passes, 1 on a failed run and 3 when a build fails.
# With DORL_SIM_ONLY=1 (mutant runs) only the full size is built and run, and the first failing run exits 1.
# UNIT_SIZES picks the sizes (full, pnr or both) and UNIT_JOBS how many runs go side by side.
# UNIT_FIRST names a test that runs ahead of the others.
set -u
cd "$(dirname "$0")/../../.." || exit 2
out=build/trk
tests="order reads wide evict victim wait limit resend late stop errors latency limit_one wait_one sop"
seeds="1 2"
sizes=${UNIT_SIZES:-full pnr}
jobs=${UNIT_JOBS:-2}
[ "${DORL_SIM_ONLY:-0}" = 1 ] && sizes="full"
passed=0
failed=0
no_build=0

# Output groups are off, so a mutant build recompiles only the files that its fault changed and
# takes the rest from the cache.
# Functions stay out of line, because inlined into the main loop they made two copies of the whole
# testbench inside coroutines, which took most of the build. IMPURE warns that such a function
# writes module variables, and is waived because every run gives the same log as with inlining.
build() {
  local name=$1
  shift
  mkdir -p "$out/$name"
  verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style -O2 --coverage-line \
    -fno-inline-funcs -Wno-IMPURE \
    -CFLAGS "-O1" --build-jobs 2 --output-groups 0 -Irtl/lib +define+DORL_ASSERT_ON "$@" \
    -Mdir "$out/$name/obj" --top-module tb_trk -o ../tb_trk \
    rtl/pkg/dorl_pkg.sv rtl/lib/dorl_rr_arb.sv rtl/lib/dorl_ram_1r1w.sv rtl/slice/dorl_trk_pick.sv \
    rtl/slice/dorl_trk_entry_pkg.sv rtl/slice/dorl_trk_entry_decide.sv \
    rtl/slice/dorl_trk_entry_progress.sv rtl/slice/dorl_trk_entry.sv rtl/slice/dorl_trk_ent.sv rtl/slice/dorl_trk_adm.sv \
    rtl/slice/dorl_trk_count.sv rtl/slice/dorl_trk_rsv.sv rtl/slice/dorl_trk_grant.sv \
    rtl/slice/dorl_trk_ctrlq.sv rtl/slice/dorl_trk_retry.sv rtl/slice/dorl_trk_req.sv rtl/slice/dorl_trk_rsp.sv \
    rtl/slice/dorl_trk.sv \
    dv/unit/trk/tb_trk.sv >"$out/$name/build.log" 2>&1
}

for size in $sizes; do
  if [ "$size" != full ] && [ "$size" != pnr ]; then
    echo "unknown size $size"
    no_build=1
    continue
  fi
  if [ "$size" = pnr ]; then
    build "$size" +define+DORL_PNR
  else
    build "$size"
  fi
  if [ $? -ne 0 ]; then
    echo "build $size failed, see $out/$size/build.log"
    no_build=1
    continue
  fi
  # runs go side by side in groups of $jobs, and a mutant run stops after the group of its first failure
  order=""
  for t in $tests; do
    if [ "$t" = "${UNIT_FIRST:-}" ]; then
      order="$t $order"
    else
      order="$order $t"
    fi
  done
  runs=()
  for t in $order; do
    for s in $seeds; do
      runs+=("$t $s")
    done
  done
  mkdir -p build/cover/trk
  for ((first = 0; first < ${#runs[@]}; first += jobs)); do
    for ((index = first; index < first + jobs && index < ${#runs[@]}; index++)); do
      read -r t s <<<"${runs[$index]}"
      {
        "$out/$size/tb_trk" +test="$t" +seed="$s" +verilator+seed+"$s" \
          +verilator+coverage+file+"build/cover/trk/${size}_${t}_$s.dat" >"$out/$size/$t.$s.log" 2>&1
        echo $? >"$out/$size/$t.$s.rc"
      } &
    done
    wait
    group_failed=0
    for ((index = first; index < first + jobs && index < ${#runs[@]}; index++)); do
      read -r t s <<<"${runs[$index]}"
      log="$out/$size/$t.$s.log"
      if [ "$(cat "$out/$size/$t.$s.rc")" = 0 ] && grep -q "^PASS" "$log" && ! grep -q "%Error\|assertion" "$log"; then
        passed=$((passed + 1))
        echo "pass $size $t $s"
      else
        failed=$((failed + 1))
        group_failed=1
        echo "FAIL $size $t $s ($log)"
      fi
    done
    # a mutant run needs only its first failing run
    [ "${DORL_SIM_ONLY:-0}" = 1 ] && [ "$group_failed" -eq 1 ] && exit 1
  done
done

# The reservation table alone at two trackers (the formal size), where the time-out check returns
# to a row every second cycle, and at the full size. It runs with the full size of the tracker.
if [ "${DORL_SIM_ONLY:-0}" != 1 ] && [[ " $sizes " == *" full "* ]]; then
  for rsv_size in small full; do
    defines=""
    [ "$rsv_size" = small ] && defines="+define+DORL_FORMAL_SMALL"
    mkdir -p "$out/rsv_$rsv_size"
    if ! verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
      --build-jobs 2 -Irtl/lib +define+DORL_ASSERT_ON $defines -Mdir "$out/rsv_$rsv_size/obj" \
      --top-module tb_rsv -o ../tb_rsv rtl/pkg/dorl_pkg.sv rtl/lib/dorl_ram_1r1w.sv rtl/slice/dorl_trk_rsv.sv \
      dv/unit/trk/tb_rsv.sv >"$out/rsv_$rsv_size/build.log" 2>&1; then
      echo "build rsv_$rsv_size failed, see $out/rsv_$rsv_size/build.log"
      no_build=1
      continue
    fi
    for s in $seeds; do
      log="$out/rsv_$rsv_size/rsv.$s.log"
      if "$out/rsv_$rsv_size/tb_rsv" +seed="$s" +verilator+seed+"$s" >"$log" 2>&1 && grep -q "^PASS" "$log" &&
        ! grep -q "%Error\|assertion" "$log"; then
        passed=$((passed + 1))
        echo "pass rsv_$rsv_size $s"
      else
        failed=$((failed + 1))
        echo "FAIL rsv_$rsv_size $s ($log)"
      fi
    done
  done
fi

echo "$passed passed, $failed failed"
[ "$no_build" -eq 0 ] || exit 3
[ "$failed" -eq 0 ] || exit 1
exit 0
