# 533 MHz, asap7 units are picoseconds
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# The logic outside launches and captures in flops of the same clock and keeps
# 30% of the cycle on its side of a port. This is a budget, not a measured
# share. It holds where the unit across the port has a flop behind at most a
# decode, as the architecture places unit boundaries, and not on every port,
# so the paths across units are timed in the whole layout build
# (scripts/pnr.sh, step top).
set port_max_delay [expr {0.3 * $clk_period}]
set port_min_delay 20

# Port delays are referred to the clock pin of the first reset synchronizer
# flop, which every unit and the top level hold. With the propagated clock
# after clock tree synthesis a port then sees the clock as the unit's flops
# see it, so an input that reaches a flop through little logic does not fail
# hold by the insertion delay. Before that the clock is ideal and nothing
# changes.
set reference_pin {}
foreach cell [get_cells -quiet {u_rst_sync* u_rst_sync/*}] {
  if {[regexp {stages\\?\[0\\?\]} [get_full_name $cell]]} {
    foreach pin [get_pins -quiet -of_objects $cell] {
      if {[regexp {/CLK$} [get_full_name $pin]]} {
        lappend reference_pin $pin
      }
    }
  }
}

# a unit without flops has no clock tree, so its delays refer to the clock itself
set reference_args {}
if {[llength $reference_pin] == 1} {
  set reference_args [list -reference_pin $reference_pin]
} elseif {[llength [all_registers]] != 0} {
  error "constraints: no single clock pin of the reset synchronizer flop u_rst_sync stages\[0\]"
}

set non_clock_inputs [delete_from_list [all_inputs] [get_ports clk]]
set all_outputs [all_outputs]

proc port_delays {inputs outputs input_max output_max} {
  global port_min_delay reference_args
  if {[llength $inputs]} {
    set_input_delay -max $input_max -clock clk {*}$reference_args $inputs
    set_input_delay -min $port_min_delay -clock clk {*}$reference_args $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -max $output_max -clock clk {*}$reference_args $outputs
    set_output_delay -min $port_min_delay -clock clk {*}$reference_args $outputs
  }
}

port_delays $non_clock_inputs $all_outputs $port_max_delay $port_max_delay

# The crossbar and the bank's decision are combinational, and the logic on
# either side of them is more than a flop and a decode (make synth and make
# synth-bank at h_default: -118.7 ps through the crossbar, -121.0 ps through
# the decision). Each keeps 40% of the cycle, above its longest path alone,
# and the logic on either side 30%, so both take the default delays and the
# bank and the port are given the other 70% outside their crossbar ports.
set cross_delay [expr {0.7 * $clk_period}]
set cross_inputs {}
set cross_outputs {}
if {[current_design] eq "sea_bank_syn"} {
  set cross_inputs [get_ports {req_valid req_req rsp_ready}]
  set cross_outputs [get_ports {req_ready rsp_valid rsp_rsp}]
}
if {[current_design] eq "sea_port_syn"} {
  set cross_inputs [get_ports {bank_ready rsp_valid rsp rsp_second_valid rsp_second}]
  set cross_outputs [get_ports {bank_valid bank_req rsp_second_ready}]
}
port_delays $cross_inputs $cross_outputs $cross_delay $cross_delay

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 2.0 $all_outputs
