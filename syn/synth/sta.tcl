# Setup timing of a mapped netlist at the slow corner before placement.
# Only data pins are timed, because the reset is not buffered yet.
set top_name $::env(IMD_TOP)
set path_limit $::env(IMD_PATHS)

foreach lib $::env(IMD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(IMD_NETLIST)
link_design $top_name
read_sdc $::env(IMD_SDC)
if {[info exists ::env(IMD_BUDGET)] && $::env(IMD_BUDGET) ne ""} {
  source [file join [file dirname [info script]] budget.tcl]
  set bits [imd_port_budget $::env(IMD_BUDGET) [get_property [get_clocks clk] period]]
  puts "port budgets $bits bits from $::env(IMD_BUDGET)"
} else {
  puts "port budgets none, every port at the defaults of $::env(IMD_SDC)"
}
set sta_recovery_removal_checks_enabled 0

# SUMMARY
set macro_count [dict create]
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  dict incr macro_count [get_property $cell ref_name]
}
dict for {ref count} $macro_count {
  puts [format "macro %-20s %d" $ref $count]
}
puts [format "worst setup slack %.1f ps" [worst_slack -max]]
puts [format "total negative slack %.1f ps" [total_negative_slack -max]]
set failing [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
puts "failing endpoints [llength $failing]"

# FAILING PATHS
# Worst path of each failing register or macro, with its number of failing
# bits, the number of cells on the path and its slowest stage. A slow stage
# is mostly an unbuffered net of high fanout, which ABC cannot see past.
proc group_name {name} {
  regsub {\.g_macro\..*} $name {} name
  regsub {\$_[A-Z0-9_]+_/.*} $name {} name
  regsub {/[A-Za-z_]+(\[[0-9]+\])?$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set groups [dict create]
foreach path $failing {
  set key [group_name [get_full_name [get_property $path endpoint]]]
  if {[dict exists $groups $key]} {
    dict set groups $key count [expr {[dict get $groups $key count] + 1}]
    continue
  }
  set cells {}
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
  }
  dict set groups $key [dict create count 1 slack [get_property $path slack] \
    depth [expr {[llength [lsort -unique $cells]] - 1}] stage $stage \
    start [get_full_name [get_property $path startpoint]]]
}

puts "failing groups [dict size $groups]"
puts "slack_ps depth stage_ps bits endpoint startpoint"
set shown 0
dict for {key group} $groups {
  if {$shown == $path_limit} {
    break
  }
  incr shown
  puts [format "%.1f %d %.1f %d %s %s" [dict get $group slack] [dict get $group depth] \
    [dict get $group stage] [dict get $group count] $key [dict get $group start]]
}

# PATHS THROUGH THE UNIT
# The worst path from each input port straight to each output port, with
# the number of output bits it reaches. A negative slack here cannot be
# closed by the budgets alone, because half of the block's slack goes to
# each end.
proc port_name {pin} {
  return [regsub {\[[0-9]+\]$} [get_full_name $pin] {}]
}

# The fan-in of each output bit, a walk of the graph without timing, names
# the input ports that reach it, and only those pairs are searched.
set inputs [dict create]
foreach port [all_inputs -no_clocks] {
  dict set inputs [get_full_name $port] $port
}
set input_ports [dict create]
set reached [dict create]
foreach output [all_outputs] {
  foreach pin [get_fanin -to $output -flat -startpoints_only] {
    set name [get_full_name $pin]
    if {[dict exists $inputs $name]} {
      set input [port_name $pin]
      dict set input_ports $input $name [dict get $inputs $name]
      dict set reached $input [get_full_name $output] $output
    }
  }
}
set through [dict create]
dict for {input pins} $input_ports {
  set paths [find_timing_paths -path_delay max -from [dict values $pins] \
    -to [dict values [dict get $reached $input]] -group_path_count 100000 -endpoint_path_count 1]
  foreach path $paths {
    set key [list [port_name [get_property $path endpoint]] $input]
    set slack [get_property $path slack]
    if {[dict exists $through $key]} {
      lassign [dict get $through $key] known bits
      dict set through $key [list [expr {min($slack, $known)}] [expr {$bits + 1}]]
    } else {
      dict set through $key [list $slack 1]
    }
  }
}

puts "port paths [dict size $through]"
puts "slack_ps bits output input"
set rows {}
dict for {key figures} $through {
  lappend rows [concat $figures $key]
}
foreach row [lsort -real -index 0 $rows] {
  lassign $row slack bits output input
  puts [format "%.1f %d %s %s" $slack $bits $output $input]
}

puts "end of report"
