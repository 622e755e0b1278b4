#!/usr/bin/env bash
# usage: syn/netlist.sh ring|axi
#   prints the path of the build's whole netlist at the pnr size, synthesized first when it is
#   missing or older than the RTL or the synthesis script
set -euo pipefail
cd "$(dirname "$0")/.."

build=$1
case $build in
  ring) out=build/syn/pnr ;;
  axi) out=build/syn/pnr-axi ;;
  *) echo "netlist: unknown build $build" >&2; exit 1 ;;
esac
netlist=$out/dorl_top.v

stale() {
  if [ ! -f "$netlist" ]; then
    echo "no netlist $netlist"
  else
    find rtl syn/synth.sh syn/ram_macros.list -newer "$netlist" -printf "%p is newer than $netlist\n" -quit
  fi
}

reason=$(stale)
if [ -n "$reason" ]; then
  echo "$build: $reason, running syn/synth.sh pnr dorl_top $build" >&2
  bash syn/synth.sh pnr dorl_top "$build" >/dev/null
  reason=$(stale)
  if [ -n "$reason" ]; then
    echo "$build: $reason after synthesis" >&2
    exit 1
  fi
fi
echo "$netlist"
