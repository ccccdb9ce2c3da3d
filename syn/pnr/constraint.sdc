# 450 MHz, times in picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk_i]

# PORT DELAYS
# Every port starts at a fifth of the period outside the unit, and the
# unit's budget file of syn/synth/budget/ then sets the maximum delay of
# every port bit between units (the reduced wrapper imd_<unit>_small takes
# the budget of its unit). An input is launched by a flop of a neighbouring
# unit on a clock tree like this one, so it changes no earlier than 100 ps
# after the ideal edge, about a tree's insertion delay and a clock-to-output
# at the slow corner. An output must hold as long, so that the minimum
# delays of the two sides of a port add up. The reset is timed like any
# other input, because it is buffered from placement on.
set port_max [expr {0.2 * $clk_period}]
set port_hold 100

set inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock clk $inputs
set_input_delay -min $port_hold -clock clk $inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min [expr {-$port_hold}] -clock clk [all_outputs]

set unit [regsub {_small$} $::env(DESIGN_NAME) {}]
set budget_file $::env(IMD_ROOT)/syn/synth/budget/$unit.tcl
if {[file exists $budget_file]} {
  source $::env(IMD_ROOT)/syn/synth/budget.tcl
  imd_port_budget $budget_file $clk_period
}
