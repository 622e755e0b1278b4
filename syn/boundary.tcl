set lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach file [glob $lib/asap7sc7p5t_*_RVT_SS_*.lib*] { read_liberty $file }
foreach macro $::env(MACROS) { read_liberty $lib/$macro.lib }
read_verilog $::env(NETLIST)
link_design $::env(BLOCK)

set registered [dict create]
foreach cell [all_registers -cells] { dict set registered [get_full_name $cell] 1 }

# cells between a port and the nearest flops, macros or other ports
proc logic_cells {cells} {
  global registered
  set count 0
  set tie 0
  foreach cell $cells {
    if {[get_property $cell is_hierarchical]} { continue }
    if {[dict exists $registered [get_full_name $cell]]} { continue }
    set kind [get_property $cell ref_name]
    if {[string match fake* $kind]} { continue }
    if {[get_property $cell is_buffer] || [get_property $cell is_inverter]} { continue }
    if {[string match TIE* $kind]} { incr tie; continue }
    incr count
  }
  return [list $count $tie]
}

set buses [dict create]
foreach port [get_ports *] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name "" base
  dict lappend buses $base $port
}

foreach base [lsort [dict keys $buses]] {
  set ports [dict get $buses $base]
  set direction [get_property [lindex $ports 0] direction]
  set bits [llength $ports]
  if {$base eq "clk_i"} { continue }
  if {$direction eq "input"} {
    set cone [get_fanout -from $ports -flat -only_cells]
    lassign [logic_cells $cone] count tie
    set outputs 0
    foreach pin [get_fanout -from $ports -flat -endpoints_only] {
      if {[get_property $pin is_port]} { incr outputs }
    }
    set verdict [expr {$count > 0 ? "logic" : "flop"}]
    if {$outputs > 0} { set verdict "to output" }
  } else {
    set cone [get_fanin -to $ports -flat -only_cells]
    lassign [logic_cells $cone] count tie
    set inputs 0
    foreach pin [get_fanin -to $ports -flat -startpoints_only] {
      if {[get_property $pin is_port]} { incr inputs }
    }
    set verdict [expr {$count > 0 ? "logic" : "flop"}]
    if {$count == 0 && $tie > 0} { set verdict "constant" }
    if {$inputs > 0} { set verdict "from input" }
  }
  puts [format "%-18s %-6s %-28s %5d %-10s %7d" $::env(BLOCK) $direction $base $bits $verdict $count]
}
