# The clock-tree stage runs this after the tree is built, in place of its own
# timing repair (SKIP_CTS_REPAIR_TIMING), so that the repair already sees
# every port against the tree.
proc imd_reference_ports { } {
  set_propagated_clock [all_clocks]

  # REFERENCE FLOP
  # The slow corner orders the flops, and the same flop is near the middle
  # at the fast corner too, because every tree level scales alike.
  set sinks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend sinks [list [get_property $pin arrival_max_rise] $pin]
  }
  if { [llength $sinks] == 0 } {
    error "no flop clock pin to time the ports against"
  }
  set sinks [lsort -real -index 0 $sinks]
  lassign [lindex $sinks [expr { [llength $sinks] / 2 }]] latency ::imd_clock_reference
  puts [format "clock reference %s at %.1f ps, flops from %.1f to %.1f ps" \
    [get_full_name $::imd_clock_reference] $latency \
    [lindex $sinks 0 0] [lindex $sinks end 0]]

  # PORT DELAYS
  # A port delay cannot be read back on its own, so every one is written out
  # and set again on the reference pin.
  set file_name $::env(RESULTS_DIR)/4_cts_ports.sdc
  write_sdc -no_timestamp $file_name
  set sdc [open $file_name]
  set commands {}
  while { [gets $sdc line] >= 0 } {
    if { ![regexp {^set_(input|output)_delay } $line] } {
      continue
    }
    if { [string match {*-reference_pin*} $line]
         || ![regsub { -clock \[get_clocks \{clk\}\] } $line \
                { -clock [get_clocks {clk}] -reference_pin $::imd_clock_reference } line] } {
      close $sdc
      error "unexpected port delay in $file_name: $line"
    }
    lappend commands $line
  }
  close $sdc
  set ports [expr { [llength [all_inputs -no_clocks]] + [llength [all_outputs]] }]
  if { [llength $commands] != 2 * $ports } {
    error "[llength $commands] port delays in $file_name for $ports ports"
  }
  unset_input_delay [all_inputs -no_clocks]
  unset_output_delay [all_outputs]
  foreach command $commands {
    eval $command
  }
  puts "[llength $commands] port delays moved onto the reference pin"
}

imd_reference_ports

# REPAIR
# As in the stock clock-tree stage
repair_timing_helper
if { [catch { detailed_placement } message] } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $message"
}
check_placement -verbose

# The stage wrote its own report before the move, so it is written again.
report_metrics 4 "cts final"
