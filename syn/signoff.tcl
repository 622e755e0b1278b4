source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set failures 0

# every net with more than one pin has routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets: $unrouted"
if {$unrouted > 0} { incr failures }

# router DRC report written by the detailed-route stage
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if {[file exists $drc_report]} {
  set channel [open $drc_report]
  foreach line [split [read $channel] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} { incr violations }
  }
  close $channel
}
puts "router DRC violations: $violations"
if {$violations > 0} { incr failures }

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
  if {$setup < 0 || $hold < 0} { incr failures }
}

puts "sign-off checks failed: $failures"
exit [expr {$failures > 0}]
