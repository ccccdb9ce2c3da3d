# 450 MHz, times in picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk_i]

# PORT DELAYS
# A neighbouring unit may spend a fifth of the period on either side of a
# port, as in the unit synthesis. An input is launched by a flop of a
# neighbouring unit on a clock tree like this one, so it changes no earlier
# than 100 ps after the ideal edge, about a tree's insertion delay and a
# clock-to-output at the slow corner. An output must hold 20 ps past the
# edge for the receiving flop. The reset is timed like any other input,
# because it is buffered from placement on.
set port_max [expr {0.2 * $clk_period}]
set input_min 100
set output_min -20

set inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
