#!/usr/bin/env bash
# usage: syn/boundary.sh [ring|axi ...]
set -euo pipefail
cd "$(dirname "$0")/.."

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
builds=${*:-ring axi}
blocks=$(sed -n 's/^block\.\(dorl_[a-z_]*\) .*/\1/p' syn/config.mk)
report=build/syn/boundary.txt
mkdir -p build/syn
: >"$report"

status=0
for build in $builds; do
  if ! netlist=$(bash syn/netlist.sh "$build"); then
    echo "$build: no netlist of the present RTL" | tee -a "$report"
    status=1
    continue
  fi
  log=$(dirname "$netlist")/boundary.log
  TOP=dorl_top BLOCKS="$(echo $blocks)" MACROS="$(echo $(cat syn/ram_macros.list))" NETLIST=$netlist \
    sta -no_init -no_splash -exit syn/boundary.tcl >"$log" 2>&1 || true
  summary=$(grep '^boundary: ' "$log" || true)
  if ! grep -q '^boundary: .* 0 with logic at both ends$' <<<"$summary"; then
    status=1
  fi
  if [ -z "$summary" ]; then
    echo "$build: the check did not finish, log $log" | tee -a "$report"
    continue
  fi
  # an empty list is the passing case, so grep finding nothing is not an error
  { grep '^boundary ' "$log" || true; } | sed "s/^boundary /$build /" | tee -a "$report"
  echo "$build: ${summary#boundary: }" | tee -a "$report"
done
exit $status
