foreach lib $::env(SEA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SEA_NETLIST)
link_design $::env(SEA_TOP)
read_sdc $::env(SEA_SDC)

# The synchronized reset is one unbuffered net to every reset flop until
# placement builds its tree, so before placement only data paths are timed
# from the synchronizer's output flop. The reset input also reaches that net
# directly, through the gate that starts reset at the next edge. Its paths into
# flops get three cycles here rather than none, so that every flop it feeds
# stays a timed endpoint. A reset shorter than that is still taken, because
# the synchronizer's own flops hold the net low for the next cycles. Its paths
# to the output ports (the AXI readies) keep one cycle.
set reset_flop [get_cells -quiet {u_rst_sync.stages\[1\]*}]
if {[llength $reset_flop] != 1} {
  set reset_flop [get_cells -quiet {u_rst_sync/stages\[1\]*}]
}
if {[llength $reset_flop] == 1} {
  set_false_path -from $reset_flop
} elseif {[llength [all_registers]] != 0} {
  error "reset synchronizer output flop not found in the netlist"
}
if {[llength [get_ports -quiet rst_n]] == 1} {
  set reset_loads [all_registers -data_pins]
  set_multicycle_path -setup 3 -from [get_ports rst_n] -to $reset_loads
  set_multicycle_path -hold 2 -from [get_ports rst_n] -to $reset_loads
}

set report $::env(SEA_REPORT)
set unit_count 10

proc section {file title} {
  set channel [open $file a]
  puts $channel "\n== $title ==\n"
  close $channel
}

proc figure {file name value} {
  set channel [open $file a]
  puts $channel "$name: $value"
  close $channel
}

close [open $report w]
section $report "check_setup"
sta::redirect_file_append_begin $report
check_setup -verbose
sta::redirect_file_end

section $report "setup paths, 10 worst endpoints"
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} \
  -digits 1 >> $report

section $report "hold paths, 5 worst endpoints"
report_checks -path_delay min -group_path_count 5 -digits 1 >> $report

sta::redirect_file_begin $::env(SEA_PATHS)
report_checks -path_delay max -group_path_count 50 -format json
sta::redirect_file_end

# endpoints grouped by the unit instance below the top
array set unit_pins {}
foreach pin [sta::endpoints] {
  set parts [split [get_full_name $pin] /]
  if {[llength $parts] > 2} {
    set unit [lindex $parts 0]
  } else {
    set unit "top"
  }
  lappend unit_pins($unit) $pin
}

# per unit, the worst endpoint of each register (bus bits taken together)
section $report "unit endpoints"
set channel [open $report a]
puts $channel [format "%-32s %10s %10s %12s" unit endpoints failing "worst ps"]
set units_json {}
foreach unit [lsort [array names unit_pins]] {
  array unset worst_of
  array unset pin_of
  set failing 0
  foreach pin $unit_pins($unit) {
    set slack [get_property $pin slack_max]
    if {$slack eq "" || $slack eq "INF"} {
      continue
    }
    if {$slack < 0} {
      incr failing
    }
    regsub -all {\[[0-9]+\]} [get_full_name $pin] {[]} register
    regsub -all {_[0-9]+_} $register {_} register
    if {![info exists worst_of($register)] || $slack < $worst_of($register)} {
      set worst_of($register) $slack
      set pin_of($register) $pin
    }
  }
  set ranked [lsort -real -stride 2 -index 1 [array get worst_of]]
  set worst [expr {[llength $ranked] ? [lindex $ranked 1] : "INF"}]
  set count [llength $unit_pins($unit)]
  puts $channel [format "%-32s %10d %10d %12s" $unit $count $failing $worst]
  set pins {}
  foreach {register slack} [lrange $ranked 0 [expr {2 * $unit_count - 1}]] {
    lappend pins $pin_of($register)
  }
  if {$pins eq {}} {
    continue
  }
  sta::redirect_string_begin
  report_checks -path_delay max -to $pins -group_path_count $unit_count -format json
  set checks [sta::redirect_string_end]
  lappend units_json [format {{"unit": "%s", "endpoints": %d, "failing": %d, "report": %s}} \
    $unit $count $failing [string trim $checks]]
}
close $channel

set channel [open $::env(SEA_UNITS) w]
puts $channel "\{\"units\": \[\n[join $units_json ",\n"]\n\]\}"
close $channel

section $report "figures"
figure $report wns [sta::worst_slack -max]
figure $report tns [sta::total_negative_slack -max]
figure $report whs [sta::worst_slack -min]
figure $report failing_endpoints [sta::endpoint_violation_count max]
figure $report endpoints [sta::endpoint_count]
