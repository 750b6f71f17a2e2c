# 533 MHz, asap7 units are picoseconds
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# the logic outside launches and captures in flops of the same clock and
# keeps 30% of the cycle on its side of every port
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

# The crossbar passes a port's queue head to its bank and a bank's response
# beat to its port, and the readies back, without a register. At the top
# level the queue head and the beat leave flops through a read mux and the
# receiving unit registers them behind a decode, so the crossbar alone keeps
# all but 20% of the cycle on each side of these ports.
if {[current_design] eq "sea_xbar_syn"} {
  set pass_delay [expr {0.2 * $clk_period}]
  set pass_inputs [delete_from_list $non_clock_inputs [get_ports rst_n]]
  port_delays $pass_inputs $all_outputs $pass_delay $pass_delay
}

# The bank's decision is combinational. At the top level its inputs leave the
# S3 registers and the entry flags' flops, and its outputs are registered in
# the bank behind a select, so alone it keeps all but 10% of the cycle on each
# side of its ports.
if {[current_design] eq "sea_bank_decide_syn"} {
  set decide_delay [expr {0.1 * $clk_period}]
  port_delays $non_clock_inputs $all_outputs $decide_delay $decide_delay
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 2.0 $all_outputs
