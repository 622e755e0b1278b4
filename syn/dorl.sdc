set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk_i]

# port budgets (ps)
set flop_side 300
set launch_min 20
set capture_hold 20

# A port is on the logic side of its boundary when logic lies between it and the nearest flops or
# macros, or when it has a combinational path to another port. Buffers, inverters and tie cells
# do not count.
proc dorl_logic_side {port registers} {
  if {[get_property $port direction] eq "input"} {
    set cells [get_fanout -from $port -flat -only_cells]
    set ends [get_fanout -from $port -flat -endpoints_only]
  } else {
    set cells [get_fanin -to $port -flat -only_cells]
    set ends [get_fanin -to $port -flat -startpoints_only]
  }
  foreach pin $ends {
    if {[get_property $pin is_port] && [get_full_name $pin] ne [get_full_name $port]} {
      return 1
    }
  }
  foreach cell $cells {
    if {[get_property $cell is_hierarchical] || [dict exists $registers [get_full_name $cell]]} {
      continue
    }
    if {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
      continue
    }
    if {![string match {fake*} [get_property $cell ref_name]] &&
        ![string match {TIE*} [get_property $cell ref_name]]} {
      return 1
    }
  }
  return 0
}

# rst_ni of the whole design is asserted asynchronously and released through dorl_rst_sync, so
# that port has no timing relation to clk_i.
if {[llength [get_cells -quiet -hierarchical u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# A unit's timing model hides the logic behind its pins, so it does not count as a flop.
set registers [dict create]
foreach cell [all_registers -cells] {
  if {![string match {dorl_*} [get_property $cell ref_name]]} {
    dict set registers [get_full_name $cell] 1
  }
}
set side [dict create input_flop {} input_logic {} output_flop {} output_logic {}]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set key [get_property $port direction]_[expr {[dorl_logic_side $port $registers] ? "logic" : "flop"}]
  dict lappend side $key $port
}

# A block's rst_ni goes straight to reset pins, but it is driven from the last flop of
# dorl_rst_sync. It is put on the logic side so that the block keeps the cycle for its reset tree.
set reset [get_ports -quiet rst_ni]
if {[llength $reset] > 0 && [lsearch [dict get $side input_flop] $reset] >= 0} {
  dict set side input_flop [lsearch -all -inline -not [dict get $side input_flop] $reset]
  dict lappend side input_logic $reset
}

# Port delays are referred to the clock pin of one flop of the block rather than to the ideal
# edge. After clock tree synthesis the flops of the block see the insertion delay, and a port
# referred to the ideal edge would fail hold by that amount, because the neighbour's launching
# and capturing flops sit at the same insertion delay.
set reference {}
set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# The logic side of a registered boundary gets all of the cycle but the flop side, which is the
# neighbour's clock to output and wire, or its wire and setup. The minimum delays assume a
# neighbour flop with no logic at the port, so they do not depend on the side.
set late [expr {$clk_period - $flop_side}]
foreach {key max} [list input_flop $late input_logic $flop_side] {
  set ports [dict get $side $key]
  if {[llength $ports] == 0} { continue }
  set_input_delay -clock clk {*}$reference -max $max $ports
  set_input_delay -clock clk {*}$reference -min $launch_min $ports
}
foreach {key max} [list output_flop $late output_logic $flop_side] {
  set ports [dict get $side $key]
  if {[llength $ports] == 0} { continue }
  set_output_delay -clock clk {*}$reference -max $max $ports
  set_output_delay -clock clk {*}$reference -min [expr {-$capture_hold}] $ports
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
