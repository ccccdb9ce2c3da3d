# Setup timing of the whole imd_top at the slow corner before placement. The
# unit netlists are linked under the netlist of imd_top without flattening,
# and only data pins are timed, because the reset is not buffered yet.
# Environment: IMD_LIBS, IMD_TOP_NETLIST, IMD_UNIT_PORTS, IMD_UNIT_NETLISTS
# (unit=file pairs), IMD_SDC, IMD_PATHS, IMD_BUDGET_OUT (folder) and
# IMD_COMMIT.
set path_limit $::env(IMD_PATHS)

# PORT CHECK
# The port list of every unit as imd_top connects it must be exactly the
# port list of the unit's own netlist, bit widths included.
proc port_lines {file_name module} {
  set lines {}
  set netlist [open $file_name]
  set inside 0
  while {[gets $netlist line] >= 0} {
    if {[regexp "^module $module\\(" $line]} {
      set inside 1
    } elseif {$inside && [regexp {^\s*(input|output|inout)\s} $line]} {
      lappend lines [string trim $line]
    } elseif {$inside && [regexp {^\s*(wire|reg|assign|endmodule)\M} $line]} {
      break
    } elseif {$inside && [regexp {^\s*[A-Za-z_\\]\S*\s+\S+\s*\($} $line]} {
      break
    }
  }
  close $netlist
  return [lsort $lines]
}

set unit_files [dict create]
foreach pair $::env(IMD_UNIT_NETLISTS) {
  lassign [split $pair =] unit file_name
  dict set unit_files $unit $file_name
}
set port_errors 0
dict for {unit file_name} $unit_files {
  set wanted [port_lines $::env(IMD_UNIT_PORTS) $unit]
  set found [port_lines $file_name $unit]
  if {[llength $wanted] == 0 || $wanted ne $found} {
    puts "Error: ports of $unit differ between imd_top and $file_name"
    incr port_errors
  }
}
if {$port_errors > 0} {
  exit 1
}
puts "unit port lists match [dict size $unit_files]"

# LINK
foreach lib $::env(IMD_LIBS) {
  read_liberty $lib
}
dict for {unit file_name} $unit_files {
  read_verilog $file_name
}
read_verilog $::env(IMD_TOP_NETLIST)
link_design -no_black_boxes imd_top
read_sdc $::env(IMD_SDC)
set sta_recovery_removal_checks_enabled 0

# SUMMARY
set units [get_cells -filter "is_hierarchical == 1" *]
puts "unit instances [llength $units]"
puts "leaf instances [llength [get_cells -hierarchical -filter {is_hierarchical == 0} *]]"
set macro_count [dict create]
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  dict incr macro_count [get_property $cell ref_name]
}
dict for {ref count} $macro_count {
  puts [format "macro %-20s %d" $ref $count]
}
puts [format "worst setup slack %.1f ps" [worst_slack -max]]
puts [format "total negative slack %.1f ps" [total_negative_slack -max]]
set failing [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max 0]
puts "failing endpoints [llength $failing]"

# PATH GROUPS
# A path is grouped by its endpoint register or macro, with the unit
# instance of its start and of its end. A slow stage is mostly an
# unbuffered net of high fanout.
proc group_name {name} {
  if {![regsub {\.g_macro\..*} $name {} name] && ![regsub {\$_[A-Z0-9_]+_/.*} $name {} name]} {
    regsub {/[A-Za-z_]+(\[[0-9]+\])?$} $name {} name
  }
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

proc unit_of {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set name [get_full_name $pin]
  if {[regexp {^(g_lane\\?\[[0-9]+\\?\]\.u_lane|u_[a-z]+)/} $name -> unit]} {
    return $unit
  }
  return imd_top
}

proc path_groups {paths} {
  set groups [dict create]
  foreach path $paths {
    set start_pin [get_property $path startpoint]
    set end_pin [get_property $path endpoint]
    set key [group_name [get_full_name $end_pin]]
    if {[dict exists $groups $key]} {
      dict set groups $key count [expr {[dict get $groups $key count] + 1}]
      continue
    }
    set cells {}
    set crossed {}
    set stage 0.0
    set last {}
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      set arrival [get_property $point arrival]
      if {$last ne {}} {
        set stage [expr {max($stage, $arrival - $last)}]
      }
      set last $arrival
      if {![get_property $pin is_port]} {
        lappend cells [file dirname [get_full_name $pin]]
      }
      set unit [unit_of $pin]
      if {[lindex $crossed end] ne $unit} {
        lappend crossed $unit
      }
    }
    dict set groups $key [dict create count 1 slack [get_property $path slack] \
      depth [expr {[llength [lsort -unique $cells]] - 1}] stage $stage \
      start [get_full_name $start_pin] units [join $crossed >]]
  }
  return $groups
}

proc print_groups {groups limit} {
  puts "slack_ps depth stage_ps bits units endpoint startpoint"
  set shown 0
  dict for {key group} $groups {
    if {$shown == $limit} {
      break
    }
    incr shown
    puts [format "%.1f %d %.1f %d %s %s %s" [dict get $group slack] [dict get $group depth] \
      [dict get $group stage] [dict get $group count] [dict get $group units] $key \
      [dict get $group start]]
  }
}

# FAILING PATHS
set failing_groups [path_groups $failing]
puts "failing groups [dict size $failing_groups]"
print_groups $failing_groups $path_limit

# PORT BUDGETS
# Every unit port bit but the clock and the reset is budgeted from this run
# at its latest arrival plus half the worst slack through it, a negative or
# missing slack counting as zero. An input bit is measured at its loads
# inside the unit and an output bit at its driver. A unit of several
# instances takes the latest input figure and the earliest output figure of
# its instances. Inputs are rounded up and outputs down to 10 ps, so that a
# driver within its output budget never reaches a load later than the load's
# input budget.
#
# A bit with no timed pin inside the unit (an unused input, or an output
# tied to a constant or wired straight through) is measured at the leaf pins
# on the other side of its net, the drivers of an input and the loads of an
# output. A bit with no timed pin on either side (a constant, or a block
# port wired straight through) takes the delays that the SDC gives the
# block's own ports (port_max), and so does an output whose driver reaches
# no timed load in the block, because no load then limits it and its own
# arrival would be a budget that only its unit's netlist meets. The reset is
# set false here, so it has no budget and keeps the delays of each unit SDC.
#
# A unit alone drives no load and sees ideal input edges, which would make it
# faster than in the block. Each input bit therefore also carries the worst
# transition at its loads, and each output bit the pin capacitance that it
# drives outside the unit, both the largest of the unit's instances.
#
# The linked netlist is not buffered, so a net of high fanout shows
# transitions of up to 900 ps, past the library limit of 320 ps that no
# layout can meet at its input. In the block the driver's layout repairs the
# net to SLEW_MARGIN inside that limit, so the transition is capped there.
set budget_step 10.0
set budget_slew_cap 256.0
set budget_period [get_property [get_clocks clk] period]
if {![info exists ::port_max]} {
  puts "Error: $::env(IMD_SDC) sets no port_max"
  exit 1
}
set scene [sta::cmd_scene]
proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e6}]
}

# Latest arrival and worst slack over the leaf pins of one direction
proc leaf_timing {pins direction} {
  set arrival {}
  set slack {}
  foreach leaf $pins {
    if {[get_property $leaf is_hierarchical] || [get_property $leaf direction] ne $direction} {
      continue
    }
    foreach property {arrival_max_rise arrival_max_fall} {
      set value [get_property $leaf $property]
      if {[finite $value] && ($arrival eq {} || $value > $arrival)} {
        set arrival $value
      }
    }
    set value [get_property $leaf slack_max]
    if {[finite $value] && ($slack eq {} || $value < $slack)} {
      set slack $value
    }
  }
  return [list $arrival $slack]
}

# Leaf pins of a net of imd_top and of the unit nets below its unit pins
# other than the given one
proc outer_leaves {pin} {
  set leaves {}
  foreach net [get_nets -quiet -of_objects $pin] {
    foreach other [get_pins -quiet -of_objects $net] {
      if {![get_property $other is_hierarchical]} {
        lappend leaves $other
      } elseif {[get_full_name $other] ne [get_full_name $pin]} {
        set below [[$other term] net]
        if {$below ne "NULL" && $below ne ""} {
          lappend leaves {*}[get_pins -quiet -of_objects $below]
        }
      }
    }
  }
  return $leaves
}

set budget [dict create]
foreach unit_cell $units {
  set unit [get_property $unit_cell ref_name]
  set prefix "[get_full_name $unit_cell]/"
  foreach pin [get_pins -of_objects $unit_cell] {
    set direction [get_property $pin direction]
    set name [string range [get_full_name $pin] [string length $prefix] end]
    if {$name eq "clk_i" || $name eq "rst_ni"} {
      continue
    }
    set inner [[$pin term] net]
    set inner_pins {}
    if {$inner ne "NULL" && $inner ne ""} {
      set inner_pins [get_pins -quiet -of_objects $inner]
    }
    lassign [leaf_timing $inner_pins $direction] arrival slack
    if {$arrival eq {}} {
      set other [expr {$direction eq "input" ? "output" : "input"}]
      lassign [leaf_timing [outer_leaves $pin] $other] arrival slack
    }
    if {$arrival ne {} && $direction eq "output" && $slack eq {}} {
      set time [expr {$budget_period - $::port_max}]
    } elseif {$arrival ne {}} {
      set time [expr {$arrival + ($slack eq {} ? 0.0 : max(0.0, $slack) / 2.0)}]
    } elseif {$direction eq "input"} {
      set time $::port_max
    } else {
      set time [expr {$budget_period - $::port_max}]
    }

    # Transition in, load out
    set extra 0.0
    if {$direction eq "input"} {
      foreach leaf $inner_pins {
        if {![get_property $leaf is_hierarchical] && [get_property $leaf direction] eq "input"} {
          set value [get_property $leaf slew_max]
          if {[finite $value]} {
            set extra [expr {max($extra, $value)}]
          }
        }
      }
      set extra [expr {min($extra, $budget_slew_cap)}]
    } else {
      set loaded [expr {$inner ne "NULL" && $inner ne "" ? $inner : [get_nets -quiet -of_objects $pin]}]
      if {$loaded ne ""} {
        set extra [$loaded pin_capacitance $scene max]
      }
      foreach leaf $inner_pins {
        if {![get_property $leaf is_hierarchical] && [get_property $leaf direction] eq "input"} {
          set extra [expr {$extra - [[$leaf liberty_port] capacitance $scene max]}]
        }
      }
      set extra [expr {max(0.0, $extra * 1e15)}]
    }

    set key [list $unit $direction $name]
    if {![dict exists $budget $key]} {
      dict set budget $key [list $time $extra]
      continue
    }
    lassign [dict get $budget $key] known_time known_extra
    if {$direction eq "input"} {
      set time [expr {max($time, $known_time)}]
    } else {
      set time [expr {min($time, $known_time)}]
    }
    dict set budget $key [list $time [expr {max($extra, $known_extra)}]]
  }
}

# Each file names the RTL it was measured on by its checksum, which the
# layouts compare with the tree they lay out.
set script_dir [file dirname [info script]]
set rtl_sum [exec $script_dir/rtl_sum.sh]
set budget_out $::env(IMD_BUDGET_OUT)
file mkdir $budget_out
file delete {*}[glob -nocomplain -directory $budget_out *.tcl]
set unit_names [lsort -unique [lmap key [dict keys $budget] {lindex $key 0}]]
foreach unit $unit_names {
  set rows {}
  dict for {key figures} $budget {
    lassign $key key_unit direction name
    lassign $figures time extra
    if {$key_unit ne $unit} {
      continue
    }
    if {![regexp {^(.*)\[([0-9]+)\]$} $name -> port bit]} {
      set port $name
      set bit -1
    }
    if {$direction eq "input"} {
      set rounded [expr {int(ceil($time / $budget_step) * $budget_step)}]
      set extra [expr {int(ceil($extra))}]
    } else {
      set rounded [expr {int(floor($time / $budget_step) * $budget_step)}]
      set extra [format %.1f [expr {ceil($extra * 10.0) / 10.0}]]
    }
    lappend rows [list $direction $port $bit $rounded $extra]
  }
  set rows [lsort -index 2 -integer $rows]
  set rows [lsort -index 1 $rows]
  set rows [lsort -index 0 $rows]
  set out [open $budget_out/$unit.tcl w]
  puts $out "# Generated by make synth-budget from the linked run of make synth at commit $::env(IMD_COMMIT)"
  puts $out "# rtl $rtl_sum"
  puts $out "# Direction, port, lowest and highest bit (- for a scalar), budget in ps, and the"
  puts $out "# transition in ps of an input or the load in fF outside the unit of an output."
  set run {}
  foreach row [concat $rows [list {}]] {
    lassign $row direction port bit time extra
    lassign $run run_direction run_port run_low run_high run_time run_extra
    if {$run ne {} && $direction eq $run_direction && $port eq $run_port && $time == $run_time \
        && $extra == $run_extra && $bit == $run_high + 1 && $bit >= 0} {
      set run [list $direction $port $run_low $bit $time $extra]
      continue
    }
    if {$run ne {}} {
      if {$run_low < 0} {
        puts $out "$run_direction $run_port - - $run_time $run_extra"
      } else {
        puts $out "$run_direction $run_port $run_low $run_high $run_time $run_extra"
      }
    }
    set run [list $direction $port $bit $bit $time $extra]
  }
  close $out
}
puts "port budgets [dict size $budget] bits of [llength $unit_names] units"

# Every unit port bit of imd_top's port lists must have a line in the files
# just written.
if {[catch {exec $script_dir/budget_check.sh $::env(IMD_UNIT_PORTS) $budget_out 2>@1} result]} {
  puts $result
  puts "Error: port budgets incomplete"
  exit 1
}
puts $result

# PATHS BETWEEN UNITS
# Paths from the block's input ports are set false first, after the figures
# above, so that every timed path through a unit input pin starts in a unit. A path crosses two pins of the hierarchy
# on one net, and OpenSTA matches one -through list for each net, so only the
# input pins are given.
set_false_path -from [all_inputs]
set unit_inputs [get_pins -of_objects $units -filter "direction == input"]
set crossing [find_timing_paths -path_delay max -through $unit_inputs -group_path_count 100000 \
  -endpoint_path_count 1 -sort_by_slack]
puts "unit crossing endpoints [llength $crossing]"
if {[llength $crossing] == 0} {
  puts "Error: no path between units"
  exit 1
}
foreach path $crossing {
  if {[get_property [get_property $path startpoint] is_port]} {
    puts "Error: crossing path from port [get_full_name [get_property $path startpoint]]"
    exit 1
  }
}
puts [format "worst crossing slack %.1f ps" [get_property [lindex $crossing 0] slack]]
set crossing_groups [path_groups $crossing]
puts "crossing groups [dict size $crossing_groups]"
print_groups $crossing_groups $path_limit

# CROSSINGS BY UNITS
# The worst path of each endpoint group, gathered by the chain of units it
# runs through, with the lane numbers left out.
set chains [dict create]
dict for {key group} $crossing_groups {
  regsub -all {g_lane\\?\[[0-9]+\\?\]\.} [dict get $group units] {g_lane[*].} chain
  if {![dict exists $chains $chain]} {
    dict set chains $chain [dict create slack [dict get $group slack] groups 0 bits 0 endpoint $key]
  }
  dict with chains $chain {
    incr groups
    incr bits [dict get $group count]
  }
}
puts "unit chains [dict size $chains]"
puts "slack_ps groups bits units worst_endpoint"
dict for {chain figures} $chains {
  puts [format "%.1f %d %d %s %s" [dict get $figures slack] [dict get $figures groups] \
    [dict get $figures bits] $chain [dict get $figures endpoint]]
}

# WORST PATH BETWEEN UNITS
report_checks -path_delay max -through $unit_inputs -fields {fanout} -digits 1

puts "end of report"
