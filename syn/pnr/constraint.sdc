# 450 MHz, times in picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk_i]

# CLOCK AT THE PORTS
# The block's clock tree balances the insertion delays of its units, so a
# neighbour's flops see the clock when this unit's own flops do, at either
# corner. Every port is timed against the ideal clock until the tree is
# built, and after clock-tree synthesis syn/pnr/cts_ports.tcl moves every
# port delay onto the clock pin of the flop with the median insertion delay
# (-reference_pin). A port is then charged for the skew of the unit's tree
# about that flop and not for the tree itself. A fixed source latency would
# not serve, because the tree at the fast corner is about half as long as
# at the slow one, and one figure cannot match both.

# PORT DELAYS
# Every port starts at a fifth of the period outside the unit, and the
# unit's budget file of syn/synth/budget/ then sets the maximum delay of
# every port bit but the clock and the reset (the reduced wrapper
# imd_<unit>_small takes the budget of its unit). An input changes no
# earlier than a neighbour's clock-to-output at the fast corner after the
# clock reaches its flop, and an output must hold as long, so that the
# minimum delays of the two sides of a port add up. The reset is timed like
# any other input, because it is buffered from placement on.
set port_max [expr {0.2 * $clk_period}]
set port_hold 20

set inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock clk $inputs
set_input_delay -min $port_hold -clock clk $inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min [expr {-$port_hold}] -clock clk [all_outputs]

set unit [regsub {_small$} $::env(DESIGN_NAME) {}]
set budget_file $::env(IMD_ROOT)/syn/synth/budget/$unit.tcl
if {![file exists $budget_file]} {
  error "no port budget file $budget_file"
}
source $::env(IMD_ROOT)/syn/synth/budget.tcl
imd_port_budget $budget_file $clk_period clk

# FANOUT
# Placement buffering keeps a signal net within 32 loads, past which an
# ASAP7 x2 driver's slew and the net's spread grow quickly. A net left past
# it after routing fails the layout check.
set_max_fanout 32 [current_design]
