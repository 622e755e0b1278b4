#!/usr/bin/env bash
# usage: dv/unit/ecc/run.sh [seed]
# With DORL_SIM_ONLY=1 (mutant runs) only the simulation runs, and a build failure exits 3.
# A mutant run takes the galois results from DORL_ECC_VECTORS when they were written by the same
# ecc_ref.py with the same arguments, because they do not depend on the RTL.
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/ecc
build=$root/build/ecc
seed=${1:-1}
passed=0
failed=0
mkdir -p "$build"
cd "$root" || exit 2

result() {
  if [ "$1" -eq 0 ]; then
    echo "PASS $2"
    passed=$((passed + 1))
  else
    echo "FAIL $2 (see $3)"
    failed=$((failed + 1))
  fi
}

packages="rtl/pkg/dorl_pkg.sv rtl/ecc/dorl_ecc_tbl_pkg.sv rtl/ecc/dorl_secded_pkg.sv"
modules="rtl/ecc/dorl_ecc_enc.sv rtl/ecc/dorl_ecc_syn.sv rtl/ecc/dorl_ecc_cor.sv"
modules="$modules rtl/ecc/dorl_secded_enc.sv rtl/ecc/dorl_secded_fix.sv rtl/ecc/dorl_secded_dec.sv"

sim_only=${DORL_SIM_ONLY:-0}

if [ "$sim_only" != 1 ]; then
# generated tables
python3 scripts/gen_ecc_tables.py --out "$build/dorl_ecc_tbl_pkg.sv" >"$build/tables.log" 2>&1 &&
  cmp rtl/ecc/dorl_ecc_tbl_pkg.sv "$build/dorl_ecc_tbl_pkg.sv" >>"$build/tables.log" 2>&1
result $? "tables match scripts/gen_ecc_tables.py" "$build/tables.log"

# lint
for top in dorl_ecc_enc dorl_ecc_syn dorl_ecc_cor dorl_secded_enc dorl_secded_dec; do
  for size in full pnr; do
    define=$([ $size = pnr ] && echo +define+DORL_PNR)
    verilator --lint-only -Wall +define+DORL_ASSERT_ON $define -Irtl/lib rtl/lint/waivers.vlt \
      "$here/lint.vlt" $packages $modules --top-module $top >"$build/lint_${top}_$size.log" 2>&1
    result $? "verilator lint $top ($size size)" "$build/lint_${top}_$size.log"
  done
done
slang --quiet -Irtl/lib -DDORL_ASSERT_ON $packages $modules >"$build/slang.log" 2>&1
result $? "slang" "$build/slang.log"

# elaboration without latches or loops
yosys -q -l "$build/elab.log" -p "read_slang -I rtl/lib $packages $modules \
  --top dorl_ecc_enc --top dorl_ecc_syn --top dorl_ecc_cor --top dorl_secded_dec; \
  hierarchy; proc; opt_clean; check -assert; select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr" \
  >/dev/null 2>&1
result $? "yosys elaboration" "$build/elab.log"
fi

# directed checks of the data array, its set-op port and scrub
data_modules="rtl/lib/dorl_fifo.sv rtl/lib/dorl_rr_arb.sv rtl/lib/dorl_ram_sp.sv rtl/lib/dorl_ram_1r1w.sv"
data_modules="$data_modules rtl/ecc/dorl_ecc_enc.sv rtl/ecc/dorl_ecc_syn.sv rtl/ecc/dorl_ecc_cor.sv"
data_modules="$data_modules rtl/slice/dorl_data_skid.sv rtl/slice/dorl_data_in.sv rtl/slice/dorl_data_evt.sv"
data_modules="$data_modules rtl/slice/dorl_data_wr.sv rtl/slice/dorl_data.sv"
data_checks=19
mkdir -p build/cover/ecc
if verilator --binary --timing --assert +define+DORL_ASSERT_ON -Irtl/lib -j 2 --coverage-line \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --top-module dorl_data_tb -Mdir "$build/data_obj" -o Vdorl_data_tb \
  $packages $data_modules "$here/dorl_data_tb.sv" >"$build/data_build.log" 2>&1; then
  result 0 "data testbench build" "$build/data_build.log"
  "$build/data_obj/Vdorl_data_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"build/cover/ecc/data_$seed.dat" \
    >"$build/data_sim.log" 2>&1
  status=$?
  grep -E '^(PASS|FAIL) ' "$build/data_sim.log"
  data_passed=$(grep -c '^PASS ' "$build/data_sim.log")
  data_failed=$(grep -c '^FAIL ' "$build/data_sim.log")
  passed=$((passed + data_passed))
  failed=$((failed + data_failed))
  # an assertion stops the simulation before the summary
  [ "$status" -eq 0 ] && [ $((data_passed + data_failed)) -eq "$data_checks" ]
  result $? "data testbench ran to its summary" "$build/data_sim.log"
else
  result 1 "data testbench build" "$build/data_build.log"
fi

# reference results from galois
vectors=$build/vectors
stamp="--seed $seed --tag-bits 40 $(sha256sum <"$here/ecc_ref.py" | cut -d' ' -f1)"
if [ "$sim_only" = 1 ] && [ -n "${DORL_ECC_VECTORS:-}" ] &&
  [ "$(cat "$DORL_ECC_VECTORS/stamp" 2>/dev/null)" = "$stamp" ]; then
  vectors=$DORL_ECC_VECTORS
  echo "PASS galois reference taken from $vectors"
elif rm -rf "$vectors" && python3 "$here/ecc_ref.py" --seed "$seed" --jobs 2 --tag-bits 40 --out "$vectors" \
  >"$build/ref.log" 2>&1; then
  echo "$stamp" >"$vectors/stamp"
  result 0 "galois reference" "$build/ref.log"
else
  result 1 "galois reference" "$build/ref.log"
  echo "$passed passed, $failed failed"
  exit 1
fi

# simulation
if verilator --cc --exe --build -j 2 --assert +define+DORL_ASSERT_ON -Irtl/lib \
  --x-assign unique --x-initial unique -Wno-fatal -CFLAGS -O1 \
  --top-module dorl_ecc_tb -Mdir "$build/obj" -o Vdorl_ecc_tb \
  $packages $modules "$here/dorl_ecc_tb.sv" "$here/tb_ecc.cpp" >"$build/build.log" 2>&1; then
  result 0 "testbench build" "$build/build.log"
else
  result 1 "testbench build" "$build/build.log"
  echo "$passed passed, $failed failed"
  exit 3
fi

"$build/obj/Vdorl_ecc_tb" --vectors "$vectors" --seed "$seed" +verilator+rand+reset+2 \
  >"$build/sim.log" 2>&1
status=$?
grep -E '^(PASS|FAIL) ' "$build/sim.log"
sim_passed=$(grep -c '^PASS ' "$build/sim.log")
sim_failed=$(grep -c '^FAIL ' "$build/sim.log")
passed=$((passed + sim_passed))
failed=$((failed + sim_failed))
if [ "$status" -ne 0 ] && [ "$sim_failed" -eq 0 ]; then
  result 1 "testbench exit status" "$build/sim.log"
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
