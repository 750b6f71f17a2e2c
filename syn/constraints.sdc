# 533 MHz, asap7 units are picoseconds
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# the logic outside launches and captures in flops of the same clock and
# keeps 30% of the cycle on its side of every port
set port_max_delay [expr {0.3 * $clk_period}]
set port_min_delay 20

set non_clock_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_max_delay -clock clk $non_clock_inputs
set_input_delay -min $port_min_delay -clock clk $non_clock_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 2.0 [all_outputs]
