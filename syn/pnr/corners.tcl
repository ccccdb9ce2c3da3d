# Per-corner slack, electrical limits and routing of a finished layout, written to IMD_REPORT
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

# CLOCK TREE
# Insertion delays are the latest arrival over the corners (the slow one) and
# the earliest (the fast one). Every port delay of the final SDC must name
# the reference pin that cts_ports.tcl chose.
proc median { values } {
  set values [lsort -real $values]
  return [lindex $values [expr { [llength $values] / 2 }]]
}

set slow {}
set fast {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend slow [get_property $pin arrival_max_rise]
  lappend fast [get_property $pin arrival_min_rise]
}
if { [llength $slow] == 0 } {
  error "no flop clock pins"
}
foreach {corner values} [list slow $slow fast $fast] {
  set values [lsort -real $values]
  puts $report [format "tree %s flops %d min %.1f median %.1f max %.1f" $corner \
    [llength $values] [lindex $values 0] [median $values] [lindex $values end]]
}

set sdc [open $::env(RESULTS_DIR)/6_final.sdc]
set delays 0
set unreferenced 0
set references {}
while { [gets $sdc line] >= 0 } {
  if { [regexp {^set_(input|output)_delay } $line] } {
    incr delays
    if { [regexp {\-reference_pin \[get_pins \{([^\}]*)\}\]} $line -> pin] } {
      dict set references $pin 1
    } else {
      incr unreferenced
    }
  }
}
close $sdc
puts $report "port delays $delays unreferenced $unreferenced references [dict size $references]"
foreach pin [dict keys $references] {
  set pin [get_pins $pin]
  puts $report [format "reference %s slow %.1f fast %.1f" [get_full_name $pin] \
    [get_property $pin arrival_max_rise] [get_property $pin arrival_min_rise]]
}

# ELECTRICAL LIMITS
# Each corner's violators are counted from its own report. The counts over
# both corners come from OpenSTA's totals, which also catch a report whose
# format this count misses. The totals follow the corner reports, because
# sta::max_fanout_violation_count crashes when no fanout check has run yet.
proc count_violators { corner check } {
  sta::redirect_string_begin
  report_check_types -$check -violators -corner $corner -max_count 1000000
  set text [sta::redirect_string_end]
  return [regexp -all -line {\(VIOLATED\)$} $text]
}

foreach corner $::env(CORNERS) {
  set counts {}
  foreach check {max_slew max_capacitance max_fanout} {
    lappend counts [count_violators $corner $check]
  }
  puts $report [format "limits %s slew %d capacitance %d fanout %d" $corner {*}$counts]
}
puts $report [format "limits all slew %d capacitance %d fanout %d" \
  [sta::max_slew_violation_count] [sta::max_capacitance_violation_count] \
  [sta::max_fanout_violation_count]]

# A limit of 1e30 means that neither the libraries nor the SDC set one.
foreach {name limit} [list slew [sta::max_slew_check_limit] \
                        capacitance [sta::max_capacitance_check_limit] \
                        fanout [sta::max_fanout_check_limit]] {
  if { $limit >= 1e29 } {
    puts $report "limit $name none"
  } else {
    puts $report [format "limit %s %g" $name $limit]
  }
}

# ROUTING
# The router writes every wire segment and via as a path of its own, so the
# wire of each signal net is decoded and its pieces are joined where they
# share a point on a layer, where a via lands, or where a point lies on a
# segment. A pin is joined where a point of the wire lies on one of its
# shapes. A net counts as open when its pins are not all joined, and as
# unrouted when it has no wire at all. Patches are left out, and a wire with
# a junction or a short counts as open, because this flow's router writes
# neither and the check does not model them.
proc find_root { name } {
  upvar parent parent
  while { $parent($name) ne $name } {
    set parent($name) $parent($parent($name))
    set name $parent($name)
  }
  return $name
}

proc join_nodes { a b } {
  upvar parent parent
  foreach node [list $a $b] {
    if { ![info exists parent($node)] } {
      set parent($node) $node
    }
  }
  set parent([find_root $a]) [find_root $b]
}

proc net_is_open { net decoder } {
  array set parent {}
  set points {}
  array set segments {}
  $decoder begin [$net getWire]
  set layer ""
  set last ""
  while { 1 } {
    set op [$decoder next]
    if { $op == $odb::dbWireDecoder_END_DECODE } {
      break
    } elseif { $op == $odb::dbWireDecoder_PATH } {
      set layer [[$decoder getLayer] getName]
      set last ""
    } elseif { $op == $odb::dbWireDecoder_POINT || $op == $odb::dbWireDecoder_POINT_EXT } {
      lassign [$decoder getPoint] x y
      set node "$layer $x $y"
      join_nodes $node $node
      lappend points $layer $x $y
      if { $last ne "" } {
        lassign $last x0 y0
        join_nodes "$layer $x0 $y0" $node
        if { $y0 == $y } {
          lappend segments($layer,h,$y) [expr {min($x0, $x)}] [expr {max($x0, $x)}] $node
        } else {
          lappend segments($layer,v,$x) [expr {min($y0, $y)}] [expr {max($y0, $y)}] $node
        }
      }
      set last [list $x $y]
    } elseif { $op == $odb::dbWireDecoder_TECH_VIA || $op == $odb::dbWireDecoder_VIA } {
      set via [expr { $op == $odb::dbWireDecoder_VIA ? [$decoder getVia] : [$decoder getTechVia] }]
      set bottom [[$via getBottomLayer] getName]
      set top [[$via getTopLayer] getName]
      lassign $last x y
      join_nodes "$bottom $x $y" "$top $x $y"
      lappend points $bottom $x $y $top $x $y
      set layer [expr { $layer eq $bottom ? $top : $bottom }]
    } elseif { $op in [list $odb::dbWireDecoder_JUNCTION $odb::dbWireDecoder_SHORT \
                        $odb::dbWireDecoder_VWIRE] } {
      return 1
    }
  }

  # Points on a segment
  foreach {layer x y} $points {
    foreach {key coord} [list "$layer,h,$y" $x "$layer,v,$x" $y] {
      if { [info exists segments($key)] } {
        foreach {low high node} $segments($key) {
          if { $low <= $coord && $coord <= $high } {
            join_nodes "$layer $x $y" $node
          }
        }
      }
    }
  }

  # Pins
  set terms {}
  foreach iterm [$net getITerms] {
    set term "pin [[$iterm getInst] getName]/[[$iterm getMTerm] getName]"
    set shapes {}
    foreach shape [$iterm getGeometries] {
      lassign $shape shape_layer rect
      lappend shapes [$shape_layer getName] [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]
    }
    lappend terms $term $shapes
  }
  foreach bterm [$net getBTerms] {
    set shapes {}
    foreach bpin [$bterm getBPins] {
      foreach box [$bpin getBoxes] {
        lappend shapes [[$box getTechLayer] getName] [$box xMin] [$box yMin] [$box xMax] [$box yMax]
      }
    }
    lappend terms "port [$bterm getName]" $shapes
  }
  foreach {term shapes} $terms {
    join_nodes $term $term
    foreach {shape_layer x0 y0 x1 y1} $shapes {
      foreach {layer x y} $points {
        if { $layer eq $shape_layer && $x0 <= $x && $x <= $x1 && $y0 <= $y && $y <= $y1 } {
          join_nodes "$layer $x $y" $term
        }
      }
    }
  }

  set roots {}
  foreach {term shapes} $terms {
    dict set roots [find_root $term] 1
  }
  return [expr { [dict size $roots] > 1 }]
}

# One decoder serves every net, because deleting a decoder per net corrupted
# the heap in this OpenROAD version.
set decoder [odb::dbWireDecoder]
set signal 0
set unrouted 0
set open 0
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
  } elseif { [net_is_open $net $decoder] } {
    incr open
    puts "open net [$net getName]"
  }
}
puts $report "nets $signal unrouted $unrouted open $open"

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
