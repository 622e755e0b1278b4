#!/usr/bin/env bash
# usage: syn/boundary.sh [BLOCK|all]
set -euo pipefail
cd "$(dirname "$0")/.."

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
block=${1:-all}
work=build/pnr
report=$work/boundary.txt
blocks=$(sed -n 's/^block\.\(dorl_[a-z_]*\) .*/\1/p' syn/config.mk)
[ "$block" = all ] || blocks=$block

status=0
printf '%-18s %-6s %-28s %5s %-6s %5s\n' block dir port bits side logic >"$report"
for name in $blocks; do
  row=$(sed -n "s/^block\.$name := //p" syn/config.mk)
  [ -n "$row" ] || { echo "boundary: unknown block $name"; exit 1; }
  read -r nickname _ macros <<<"$row"
  netlist=$work/results/asap7/$nickname/base/1_2_yosys.v
  [ -f "$netlist" ] || bash syn/pnr.sh "$name" synth >/dev/null || true
  if [ ! -f "$netlist" ]; then
    echo "$name: no synthesized netlist"
    status=1
    continue
  fi
  BLOCK=$name MACROS="$macros" NETLIST=$netlist sta -no_init -no_splash -exit syn/boundary.tcl \
    >"$work/boundary_$name.log" 2>&1 || { echo "$name: sta failed, log $work/boundary_$name.log"; status=1; continue; }
  grep "^$name " "$work/boundary_$name.log" | sort -k2,2 -k3,3 >>"$report"
done
cat "$report"
exit $status
