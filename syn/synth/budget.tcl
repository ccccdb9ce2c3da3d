# Sets the port delays of a budget file of syn/synth/budget/ on the current
# design, against the given clock. An input bit takes its figure as its
# maximum input delay and its transition as its input transition, and an
# output bit the rest of the period as its maximum output delay and its load
# as its pin load. Bits past the width of a reduced build are skipped, but a
# port the design lacks stops the run, because its budget file is then out
# of date.
proc imd_port_budget {file_name period {clock clk}} {
  set budget [open $file_name]
  set count 0
  while {[gets $budget line] >= 0} {
    if {[regexp {^\s*(#|$)} $line]} {
      continue
    }
    if {[llength $line] != 6} {
      close $budget
      error "$file_name: unparsed line: $line"
    }
    lassign $line direction port low high arrival extra
    if {$low eq "-"} {
      set names [list $port]
    } else {
      set names {}
      for {set bit $low} {$bit <= $high} {incr bit} {
        lappend names "$port\[$bit\]"
      }
    }
    set ports [get_ports -quiet $names]
    if {[llength $ports] == 0} {
      if {[llength [get_ports -quiet [list $port "$port\[*\]"]]] == 0} {
        close $budget
        error "$file_name: no port $port in the design"
      }
      continue
    }
    if {$direction eq "input"} {
      set_input_delay -max $arrival -clock $clock $ports
      set_input_transition $extra $ports
    } elseif {$direction eq "output"} {
      set_output_delay -max [expr {$period - $arrival}] -clock $clock $ports
      set_load -pin_load $extra $ports
    } else {
      close $budget
      error "$file_name: unparsed line: $line"
    }
    incr count [llength $ports]
  }
  close $budget
  return $count
}
