# 450 MHz, times in picoseconds. Every port is given a fifth of the period
# outside the block, on both sides.
set clk_period 2222
set port_delay [expr {0.2 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk_i]
set_input_delay $port_delay -clock clk [all_inputs -no_clocks]
set_output_delay $port_delay -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
