# Clock pin at the middle of the bottom edge, the nearest point to the centre
# of the clock tree that an edge offers
set die [ord::get_die_area]
set middle [expr {([lindex $die 0] + [lindex $die 2]) / 2.0}]
place_pin -pin_name clk_i -layer M5 -location [list $middle [lindex $die 1]] -force_to_die_boundary
