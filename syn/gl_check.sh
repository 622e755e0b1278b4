#!/usr/bin/env bash
# usage: syn/gl_check.sh [netlist]
set -euo pipefail
cd "$(dirname "$0")/.."

flow=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow/platforms/asap7/verilog/stdcell
out=build/syn/gl
mkdir -p "$out"

# the whole design at the pnr size, as synthesized by make synth-pnr
netlist=${1:-build/syn/pnr/dorl_top.v}
if [ ! -f "$netlist" ]; then
  bash syn/synth.sh pnr
fi

# the macro mapping must read exactly like the behavioural RAM models
status=0
while read -r dual depth width; do
  for build in behavioural macros; do
    defines=""
    [ "$build" = macros ] && defines="-DDORL_MACROS"
    iverilog -g2012 -Irtl/lib $defines -o "$out/ram_$build" \
      -Pdorl_ram_map_tb.Dual="$dual" -Pdorl_ram_map_tb.Depth="$depth" -Pdorl_ram_map_tb.Width="$width" \
      rtl/lib/dorl_ram_sp.sv rtl/lib/dorl_ram_1r1w.sv syn/fakeram_models.v syn/dorl_ram_map_tb.sv \
      2>"$out/ram_$build.log"
    vvp -n "$out/ram_$build" >"$out/ram_$build.txt"
  done
  if cmp -s "$out/ram_behavioural.txt" "$out/ram_macros.txt"; then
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

# gate-level netlist from unknown state through reset
iverilog -g2012 -DDORL_PNR -o "$out/gl_sim" -s dorl_gl_tb \
  rtl/pkg/dorl_pkg.sv syn/dorl_gl_tb.sv "$netlist" syn/fakeram_models.v \
  "$cells"/asap7sc7p5t_AO_RVT_TT_201020.v "$cells"/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  "$cells"/asap7sc7p5t_OA_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  "$cells"/asap7sc7p5t_SIMPLE_RVT_TT_201020.v 2>"$out/gl_compile.log"
vvp -n "$out/gl_sim" | tee "$out/gl_sim.log"
grep -q "gate-level reset check: 0 errors" "$out/gl_sim.log" || status=1
grep -q "gate-level transaction check: 0 errors" "$out/gl_sim.log" || status=1

exit $status
