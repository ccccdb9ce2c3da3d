# 450 MHz, times in picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk_i]

# CLOCK AT THE PORTS
# A unit's neighbours launch and capture on a clock tree balanced with its
# own, so every port is timed against a virtual clock whose source latency
# is the insertion delay expected at the unit's flops (IMD_CLOCK_LATENCY in
# config.mk). The source latency stays after clock-tree synthesis, while the
# ideal latency given to the unit's own clock is replaced by its propagated
# tree. A flop-to-output path and an input's hold are then charged only for
# the difference between the unit's tree and that figure.
set io_latency $::env(IMD_CLOCK_LATENCY)
create_clock -name clk_io -period $clk_period
set_clock_latency -source $io_latency [get_clocks clk_io]
set_clock_latency $io_latency [get_clocks clk]

# PORT DELAYS
# Every port starts at a fifth of the period outside the unit, and the
# unit's budget file of syn/synth/budget/ then sets the maximum delay of
# every port bit between units (the reduced wrapper imd_<unit>_small takes
# the budget of its unit). An input changes no earlier than a neighbour's
# clock-to-output at the fast corner after the clock reaches its flop, and
# an output must hold as long, so that the minimum delays of the two sides
# of a port add up. The reset is timed like any other input, because it is
# buffered from placement on.
set port_max [expr {0.2 * $clk_period}]
set port_hold 20

set inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock clk_io $inputs
set_input_delay -min $port_hold -clock clk_io $inputs
set_output_delay -max $port_max -clock clk_io [all_outputs]
set_output_delay -min [expr {-$port_hold}] -clock clk_io [all_outputs]

set unit [regsub {_small$} $::env(DESIGN_NAME) {}]
set budget_file $::env(IMD_ROOT)/syn/synth/budget/$unit.tcl
if {[file exists $budget_file]} {
  source $::env(IMD_ROOT)/syn/synth/budget.tcl
  imd_port_budget $budget_file $clk_period clk_io
}

# FANOUT
# Placement buffering keeps a signal net within 32 loads, past which an
# ASAP7 x2 driver's slew and the net's spread grow quickly. A net left past
# it after routing fails the layout check.
set_max_fanout 32 [current_design]
