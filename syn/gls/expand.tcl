# The joined netlist with every ASAP7 cell replaced by its Liberty function
# and the units kept as modules. Arguments: build folder, units.
yosys -import

set build_dir [lindex $argv 0]
set units     [lrange $argv 1 end]

foreach lib [lsort [glob $build_dir/lib/asap7sc7p5t_*.lib]] {
  read_liberty -ignore_miss_func $lib
}
read_verilog -sv -lib -DSYNTHESIS rtl/imd_ram_1r1w.sv rtl/imd_ram_sp.sv
read_verilog $build_dir/imd_top.v
hierarchy -check -top imd_top

setattr -mod -set keep_hierarchy 1 {*}$units
flatten
opt_clean
select -assert-none t:*_ASAP7_75t_*

tee -o $build_dir/expand_stat.txt stat
write_verilog -noattr $build_dir/imd_top_cells.v
