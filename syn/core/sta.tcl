# Setup timing of the mapped rule memory at the slow corner. Only data pins
# are timed because the reset is not buffered before placement.
set build_dir $::env(CORE_BUILD)
set top_name  $::env(CORE_TOP)
set period    $::env(CORE_PERIOD)

foreach lib [glob $build_dir/lib/asap7sc7p5t_*.lib] {
  read_liberty $lib
}
foreach lib $::env(CORE_RAM_LIB) {
  read_liberty $lib
}
read_verilog $build_dir/netlist.v
link_design $top_name

# CONSTRAINTS
# Times in picoseconds, from the first library read
create_clock -name clk -period $period [get_ports clk_i]
set_input_delay 0 -clock clk [all_inputs -no_clocks]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.898 [all_outputs]

# REPORTS
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
report_tns
report_wns
report_worst_slack -max
