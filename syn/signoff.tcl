source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# nets with two or more pins and no routed wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "routed nets: [expr {$nets - $unrouted}] of $nets"

# slack at both corners with extracted parasitics where the flow wrote them
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  estimate_parasitics -placement
}
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set tns [sta::total_negative_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts [format "corner %s: worst setup slack %.1f ps, setup TNS %.1f ps, worst hold slack %.1f ps" \
    $corner $setup $tns $hold]
}
