set lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach file [glob $lib/asap7sc7p5t_*_RVT_SS_*.lib*] { read_liberty $file }
foreach macro $::env(MACROS) { read_liberty $lib/$macro.lib }
read_verilog $::env(NETLIST)
link_design $::env(BLOCK)

# the constraint file sorts every port onto the flop or the logic side of its boundary
read_sdc syn/dorl.sdc

set buses [dict create]
dict for {key ports} $side {
  lassign [split $key _] direction kind
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] "" base
    dict set buses $base direction $direction
    dict update buses $base bus {
      dict incr bus bits
      dict incr bus $kind
    }
  }
}

dict for {base bus} $buses {
  set logic [expr {[dict exists $bus logic] ? [dict get $bus logic] : 0}]
  set verdict [expr {$logic > 0 ? "logic" : "flop"}]
  puts [format "%-18s %-6s %-28s %5d %-6s %5d" $::env(BLOCK) [dict get $bus direction] $base \
    [dict get $bus bits] $verdict $logic]
}
