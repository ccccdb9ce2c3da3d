# 450 MHz, times in picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk_i]
set_false_path -from [get_ports rst_ni]

# PORT DELAYS
# The ports of imd_top get a fifth of the period outside the block on both
# sides. A unit run starts from the same figures and then reads its own
# budget file, which replaces them at every port between units.
set port_max [expr {0.2 * $clk_period}]
set port_hold 100

set inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock clk $inputs
set_input_delay -min $port_hold -clock clk $inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min [expr {-$port_hold}] -clock clk [all_outputs]
