# The netlist of the reduced imd_top's own logic and the unit netlists joined
# into one file. Arguments: build folder, units.
yosys -import

set build_dir [lindex $argv 0]
set units     [lrange $argv 1 end]

foreach lib [lsort [glob $build_dir/lib/asap7sc7p5t_*.lib]] {
  read_liberty -lib $lib
}
read_verilog -sv -lib -DSYNTHESIS rtl/imd_ram_1r1w.sv rtl/imd_ram_sp.sv
read_verilog $build_dir/top/imd_top.v
foreach unit $units {
  read_verilog $build_dir/units/$unit.v
}

# A port that imd_top connects with another width than the unit's netlist
# gives it would only be padded or cut, so it stops the link.
tee -o $build_dir/link_check.log hierarchy -check -top imd_top
if {[regexp {Resizing cell port} [read [open $build_dir/link_check.log]]]} {
  error "unit port widths differ between imd_top and the unit netlists"
}
select -assert-none t:\$*
check -assert

tee -o $build_dir/stat.txt stat
write_verilog -noattr -noexpr $build_dir/imd_top.v
