#!/usr/bin/env bash
# yosys elaboration check of one build: no latch, loop, undriven or multiply driven net
set -euo pipefail
variant=$1
shift
log=build/elab_${variant}${1:+_pnr}.log
mkdir -p build
yosys -q -l "$log" -p "
read_slang -Irtl/lib $* -f rtl/${variant}.f --top dorl_top
hierarchy -check -top dorl_top
proc
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
" >/dev/null || { echo "elab $variant $*: FAILED (see $log)"; grep -E "ERROR|Warning" "$log" | head -20; exit 1; }
echo "elab $variant $*: no latch, loop, undriven or multiply driven net"
