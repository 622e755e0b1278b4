#!/usr/bin/env bash
# usage: syn/gl_check.sh [ring|axi ...]
set -euo pipefail
cd "$(dirname "$0")/.."

flow=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow/platforms/asap7/verilog/stdcell
builds=${*:-ring axi}
out=build/syn/gl
mkdir -p "$out"

# the macro mapping must read exactly like the behavioural RAM models
status=0
while read -r dual depth width; do
  for build in behavioural macros; do
    defines=""
    [ "$build" = macros ] && defines="-DDORL_MACROS"
    rm -f "$out/ram_$build.txt"
    iverilog -g2012 -Irtl/lib $defines -o "$out/ram_$build" \
      -Pdorl_ram_map_tb.Dual="$dual" -Pdorl_ram_map_tb.Depth="$depth" -Pdorl_ram_map_tb.Width="$width" \
      rtl/lib/dorl_ram_sp.sv rtl/lib/dorl_ram_1r1w.sv syn/fakeram_models.v syn/dorl_ram_map_tb.sv \
      2>"$out/ram_$build.log" && vvp -n "$out/ram_$build" >"$out/ram_$build.txt" || true
  done
  if [ ! -s "$out/ram_behavioural.txt" ] || [ ! -s "$out/ram_macros.txt" ]; then
    echo "ram mapping $dual $depth x $width: no read data, logs $out/ram_*.log"
    status=1
  elif cmp -s "$out/ram_behavioural.txt" "$out/ram_macros.txt"; then
    echo "ram mapping $dual $depth x $width: same read data"
  else
    echo "ram mapping $dual $depth x $width: read data differs"
    status=1
  fi
done <<LIST
0 2048 275
0 8192 275
0 256 408
0 512 752
1 512 16
1 1024 32
1 48 307
1 48 275
1 32 307
1 8 569
1 8 656
LIST

# each build's netlist from unknown state through reset and one transaction
results=""
for build in $builds; do
  case $build in
    ring) bench=dorl_gl_tb ;;
    axi) bench=dorl_gl_axi_tb ;;
    *) results+="$build gate-level check: failed, unknown build"$'\n'; status=1; continue ;;
  esac
  log=$out/$build.log
  rm -f "$out/$build.sim" "$log"

  result=passed
  if ! netlist=$(bash syn/netlist.sh "$build"); then
    result="failed, no netlist of the present RTL"
  elif ! iverilog -g2012 -DDORL_PNR -o "$out/$build.sim" -s $bench \
      rtl/pkg/dorl_pkg.sv syn/$bench.sv "$netlist" syn/fakeram_models.v \
      "$cells"/asap7sc7p5t_AO_RVT_TT_201020.v "$cells"/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
      "$cells"/asap7sc7p5t_OA_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v \
      "$cells"/asap7sc7p5t_SIMPLE_RVT_TT_201020.v 2>"$out/$build.compile.log"; then
    result="failed, compile error in $out/$build.compile.log"
  else
    echo "$build: simulating $netlist"
    vvp -n "$out/$build.sim" 2>&1 | tee "$log" | sed -u "s/^/$build: /" || result="failed, simulator error"
    for check in reset transaction; do
      line=$(grep "^gate-level $check check: " "$log" || true)
      if [ -z "$line" ]; then
        result="failed, no $check result"
      elif [ "$line" != "gate-level $check check: 0 errors" ]; then
        [ "$result" != passed ] || result="failed, $line"
      fi
    done
  fi
  [ "$result" = passed ] || status=1
  results+="$build gate-level check: $result"$'\n'
done

echo
printf '%s' "$results"
exit $status
