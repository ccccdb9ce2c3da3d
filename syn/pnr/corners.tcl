# Per-corner slack and routing of a finished layout, written to IMD_REPORT
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# The flow's own final timing folds both corners into one figure, so the
# extracted parasitics are read again and each corner is asked alone.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set report [open $::env(IMD_REPORT) w]
puts $report "design $::env(DESIGN_NAME)"

# TIMING
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    # Slacks are rounded down to 0.1 ps, so that a slack just below zero
    # is not written as -0.0 and read as met.
    set slack [sta::worst_slack -corner $corner -$min_max]
    set tns [sta::total_negative_slack -corner $corner -$min_max]
    set slack [expr {floor($slack * 10.0) / 10.0}]
    set tns [expr {floor($tns * 10.0) / 10.0}]
    puts $report [format "corner %s %s worst %.1f tns %.1f" $corner $min_max $slack $tns]
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set signal 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "nets $signal unrouted $unrouted"

# CELLS
# Fillers, tap cells and decaps are left out of the logic count.
set logic 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if { $type == "BLOCK" } {
    incr macros
  } elseif { $type in {CORE CORE_TIEHIGH CORE_TIELOW} } {
    incr logic
  }
}
puts $report "cells $logic macros $macros"
puts $report "end of report"
close $report

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded
  report_checks -path_delay min -corner $corner -format full_clock_expanded
}
