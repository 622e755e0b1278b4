#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
out=build/trk
tests="order reads wide evict wait limit resend stop errors latency"
seeds="1 2"
passed=0
failed=0

build() {
  local name=$1
  shift
  mkdir -p "$out/$name"
  verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
    -CFLAGS "-O1" --build-jobs 2 -Irtl/lib +define+DORL_ASSERT_ON "$@" \
    -Mdir "$out/$name/obj" --top-module tb_trk -o ../tb_trk \
    rtl/pkg/dorl_pkg.sv rtl/lib/dorl_rr_arb.sv rtl/slice/dorl_trk_entry.sv \
    rtl/slice/dorl_trk_adm.sv rtl/slice/dorl_trk_retry.sv rtl/slice/dorl_trk.sv \
    dv/unit/trk/tb_trk.sv >"$out/$name/build.log" 2>&1
}

for size in full pnr; do
  if [ "$size" = pnr ]; then
    build "$size" +define+DORL_PNR
  else
    build "$size"
  fi
  if [ $? -ne 0 ]; then
    echo "build $size failed, see $out/$size/build.log"
    failed=$((failed + 1))
    continue
  fi
  for t in $tests; do
    for s in $seeds; do
      log="$out/$size/$t.$s.log"
      "$out/$size/tb_trk" +test="$t" +seed="$s" +verilator+seed+"$s" >"$log" 2>&1
      if [ $? -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "%Error\|assertion" "$log"; then
        passed=$((passed + 1))
        echo "pass $size $t $s"
      else
        failed=$((failed + 1))
        echo "FAIL $size $t $s ($log)"
      fi
    done
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
