set lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach file [glob $lib/asap7sc7p5t_*_RVT_SS_*.lib*] { read_liberty $file }
foreach macro $::env(MACROS) { read_liberty $lib/$macro.lib }
read_verilog $::env(NETLIST)
link_design $::env(TOP)

set blocks $::env(BLOCKS)
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}

# layout block instances, outermost first
set instances {}
foreach cell [get_cells -hierarchical -filter "is_hierarchical==1" *] {
  regsub {\$.*} [get_property $cell ref_name] "" module
  if {[lsearch -exact $blocks $module] >= 0} {
    lappend instances [list [get_full_name $cell] $module]
  }
}
set instances [lsort -index 0 $instances]
if {[llength $instances] == 0} {
  puts "boundary: no layout block in $::env(NETLIST)"
  exit 1
}

proc block_of {name} {
  global instances
  foreach instance $instances {
    set path [lindex $instance 0]
    if {[string first "$path/" $name] == 0} { return $path }
  }
  return ""
}

# Walks from a pin through buffers and inverters, one cell level at a time, and returns the first
# cell that is neither a buffer, an inverter, a tie cell, a flop nor a macro, or nothing.
proc first_logic {pin toward} {
  global registers
  set frontier [list $pin]
  set seen [dict create]
  while {[llength $frontier] > 0} {
    if {$toward eq "fanout"} {
      set cells [get_fanout -from $frontier -flat -only_cells -levels 1]
    } else {
      set cells [get_fanin -to $frontier -flat -only_cells -levels 1]
    }
    set frontier {}
    foreach cell $cells {
      set name [get_full_name $cell]
      if {[dict exists $seen $name]} { continue }
      dict set seen $name 1
      if {[get_property $cell is_hierarchical] || [dict exists $registers $name]} { continue }
      set ref [get_property $cell ref_name]
      if {[string match {fake*} $ref] || [string match {TIE*} $ref]} { continue }
      if {![get_property $cell is_buffer] && ![get_property $cell is_inverter]} { return $cell }
      set next [expr {$toward eq "fanout" ? "output" : "input"}]
      lappend frontier {*}[get_pins -of_objects $cell -filter "direction==$next"]
    }
  }
  return ""
}

# Every output pin of a block is checked on both sides, and every input pin for logic that lies
# outside every block. A bus is one row, with the number of its bits at fault.
set rows [dict create]
foreach instance $instances {
  lassign $instance path module
  foreach pin [get_pins $path/*] {
    regsub {^.*/} [get_full_name $pin] "" port
    regsub {\[[0-9]+\]$} $port "" bus
    if {$bus eq "clk_i" || $bus eq "rst_ni"} { continue }
    set direction [get_property $pin direction]
    set key [list $path $bus $direction]
    if {![dict exists $rows $key]} { dict set rows $key [list 0 0 ""] }
    lassign [dict get $rows $key] bits faults neighbour
    incr bits
    if {$direction eq "output"} {
      set inside [first_logic $pin fanin]
      set outside [first_logic $pin fanout]
      if {$inside ne "" && $outside ne ""} {
        incr faults
        set neighbour [block_of [get_full_name $outside]]
        if {$neighbour eq ""} { set neighbour "(outside every block)" }
      }
    } else {
      set outside [first_logic $pin fanin]
      if {$outside ne "" && [block_of [get_full_name $outside]] eq ""} {
        incr faults
        set neighbour "(outside every block)"
      }
    }
    dict set rows $key [list $bits $faults $neighbour]
  }
}

set total 0
dict for {key row} $rows {
  lassign $key path bus direction
  lassign $row bits faults neighbour
  if {$faults == 0} { continue }
  incr total
  puts [format "boundary %-40s %-6s %-28s %5d/%-5d %s" $path $direction $bus $faults $bits $neighbour]
}
puts "boundary: [llength $instances] block instances, [dict size $rows] port buses, $total with logic at both ends"
