source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set report $::env(SEA_REPORT)
set channel [open $report w]

# every signal net with two or more pins must carry routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted_nets: $unrouted"

read_spef $::env(RESULTS_DIR)/6_final.spef
puts $channel "endpoints: [sta::endpoint_count]"
foreach corner $::env(CORNERS) {
  puts $channel "setup_ws_$corner: [sta::worst_slack -max -corner $corner]"
  puts $channel "setup_tns_$corner: [sta::total_negative_slack -max -corner $corner]"
  puts $channel "hold_ws_$corner: [sta::worst_slack -min -corner $corner]"
}
close $channel

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -digits 1 >> $report
  report_checks -path_delay min -corner $corner -group_path_count 5 -digits 1 >> $report
}
