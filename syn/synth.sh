#!/usr/bin/env bash
# usage: syn/synth.sh [full|pnr] [module] [ring|axi]
#   a module other than dorl_top is synthesized and timed alone, into build/syn/SIZE-MODULE,
#   and dorl_top of the axi build goes into build/syn/SIZE-axi
set -euo pipefail
cd "$(dirname "$0")/.."

size=${1:-full}
top=${2:-dorl_top}
build=${3:-ring}
flow=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow/platforms/asap7
lib=$platform/lib/NLDM
out=build/syn/$size
[ "$top" = dorl_top ] || out=$out-$top
filelist=rtl/ring.f
case $top in *axi*) filelist=rtl/axi.f ;; esac
if [ "$build" = axi ]; then
  filelist=rtl/axi.f
  [ "$top" != dorl_top ] || out=$out-axi
fi
export TMPDIR=/tmp

case $size in
  full) defines="-DDORL_MACROS" ;;
  pnr) defines="-DDORL_MACROS -DDORL_PNR" ;;
  *) echo "unknown size $size"; exit 1 ;;
esac

# The front end gives every slice instance its own copy of the slice modules, so at the full size
# eight copies were mapped one after the other. The slice is synthesized and timed once instead.
# The whole design takes its netlist as a black box for the cell count and its timing model for
# the paths that cross the slice ports. Both builds share the slice, so the second build reuses
# the run when no source is newer than its model.
slice_args=""
slice_stat=""
slice_model=""
if [ "$size" = full ] && [ "$top" = dorl_top ]; then
  slice_stat=build/syn/full-dorl_slice/stat.json
  slice_model=build/syn/full-dorl_slice/dorl_slice.lib
  if [ ! -f "$slice_model" ] || [ -n "$(find rtl syn -newer "$slice_model" -print -quit)" ]; then
    bash syn/synth.sh full dorl_slice
  fi
  slice_args="--blackboxed-module dorl_slice"
fi

std_libs="$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macro_libs=$(sed "s|.*|$lib/&.lib|" syn/ram_macros.list)
libs=$(echo $std_libs $macro_libs)
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
liberty_args=$(printf -- '-liberty %s ' $libs)

mkdir -p "$out"
rm -f "$out"/timing.txt "$out"/paths.txt "$out"/endpoints.txt "$out"/unit_slack.txt
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"

# synthesis with the hierarchy kept for the per-unit report
cat >"$out/synth.tcl" <<TCL
yosys -import
read_liberty -overwrite -setattr liberty_cell -lib $libs
read_slang -Irtl/lib -DSYNTHESIS $defines --keep-hierarchy --compat=vcs --ignore-assertions $slice_args \
  --top $top -f $filelist
setattr -unset init
hierarchy -check -top $top
synth -top $top -run :fine

# every RAM over 4096 bits must have been mapped to a macro, and only constant tables remain
foreach path [split [string trim [tee -q -s result.string select -list t:\\\$mem_v2]] "\n"] {
  if {\$path eq ""} { continue }
  set slash [string first "/" \$path]
  set module [string range \$path 0 [expr {\$slash - 1}]]
  set cell [string range \$path [expr {\$slash + 1}] end]
  set bits [expr {[rtlil::get_param -uint \$module \$cell SIZE] * [rtlil::get_param -uint \$module \$cell WIDTH]}]
  if {\$bits > 4096 && [rtlil::get_param -uint \$module \$cell WR_PORTS] > 0} {
    error "\$path: \$bits bits of RAM left to flops"
  }
}

synth -top $top -run fine: -noabc
yosys rename -wire -suffix _reg t:\\\$_*DFF*
opt -purge
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $dont_use
opt
setundef -zero
abc $liberty_args $dont_use -constr $out/abc.constr -D 1739
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
check -assert -mapped
tee -o $out/stat.txt stat -top $top $liberty_args
tee -q -o $out/stat.json stat -json -top $top $liberty_args

# The parameters of a black box instance are constants of the slice, and OpenSTA reads none.
foreach line [split [tee -q -s result.string dump t:dorl_slice] "\n"] {
  if {[regexp {^ +parameter \\\\(\S+) } \$line -> name]} { setparam -unset \$name t:dorl_slice }
}
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
TCL
yosys -q -l "$out/yosys.log" -c "$out/synth.tcl" >/dev/null
python3 syn/cell_report.py "$out/stat.json" "$top" $slice_stat | tee "$out/units.txt"

# timing at the WC corner after buffering without placement
cat >"$out/sta.tcl" <<TCL
foreach file {$libs $slice_model} { read_liberty \$file }
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro {$(echo $(cat syn/ram_macros.list))} { read_lef $platform/lef/\$macro.lef }

foreach model {$slice_model} { source syn/model_master.tcl }
read_verilog $out/$top.v
link_design $top
read_sdc syn/dorl.sdc

# the reset tree is buffered only after placement, so recovery and removal are checked by make pnr
sta::set_recovery_removal_checks_enabled 0

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design -pre_placement
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format summary
report_wns
report_tns
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} > $out/paths.txt
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -format end > $out/endpoints.txt
TCL
[ "$top" = dorl_top ] || echo "write_timing_model -library_name $top $out/$top.lib" >>"$out/sta.tcl"
openroad -no_init -no_splash -threads 2 -exit "$out/sta.tcl" 2>&1 | grep -v "^\\[WARNING STA-1212\\]" >"$out/timing.txt"

# worst slack and failing endpoints per unit
awk '$NF == "(VIOLATED)" || $NF == "(MET)" {
  slack = $(NF-1)
  n = split($1, part, "/")
  if (n == 1) unit = "output ports"
  else if ($1 ~ /^u_core\/gen_slice/) unit = part[2]
  else if ($1 ~ /^u_core\//) unit = (n > 3) ? part[2] : "core own logic"
  else unit = (n > 2) ? part[1] : "top own logic"
  if (!(unit in worst) || slack < worst[unit]) worst[unit] = slack
  failing[unit] += (slack < 0)
}
END {
  for (unit in worst) printf "%-24s\t%10.1f\t%8d\n", unit, worst[unit], failing[unit]
}' "$out/endpoints.txt" | sort -t$'\t' -k2,2n >"$out/unit_slack.txt"
sed -n '/^Startpoint/,$p' "$out/timing.txt"
printf '%-24s %10s %8s\n' unit "worst (ps)" failing
cat "$out/unit_slack.txt"
