# One unit of the reduced imd_top mapped to ASAP7 cells. Arguments: build
# folder, file list, unit.
yosys -import

set build_dir [lindex $argv 0]
set file_list [lindex $argv 1]
set unit      [lindex $argv 2]

set cell_libs [lsort [glob $build_dir/lib/asap7sc7p5t_*.lib]]
set seq_lib   [lindex [glob $build_dir/lib/asap7sc7p5t_SEQ_*.lib] 0]
set rams      {imd_ram_1r1w imd_ram_sp}

# abc reads the Liberty files directly. The merged SCL cache was at times
# written short on this machine, and abc then failed with status B.
libcache -scl -disable

# READ
# Every RAM wrapper stays a black box with its Depth and Width, and the
# simulation runs the wrapper's own RTL over the macro models. Mapped to
# flops, the small arrays took most of the cells of the netlist.
foreach lib $cell_libs {
  read_liberty -lib $lib
}
read_verilog -sv -lib -DSYNTHESIS {*}[lmap ram $rams {string cat rtl/$ram.sv}]
# Every unit's own default is the full-size configuration, and imd_top
# passes the reduced one.
read_slang -D SYNTHESIS -f $file_list --top $unit -G Cfg=imd_pkg::ImdCfgSmall \
  {*}[concat {*}[lmap ram $rams {list --blackboxed-module $ram}]]
setparam -unset AddrW -unset UseMacros {*}[lmap ram $rams {string cat t:$ram}]
hierarchy -check -top $unit

# GENERIC SYNTHESIS
synth -top $unit -flatten
opt_clean -purge

# MAPPING
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
dfflibmap -liberty $seq_lib {*}$dont_use
abc {*}$lib_args {*}$dont_use
# Undefined constants are tied low, as in the synthesis flow. yosys leaves
# an x where it removes a flop that never leaves its reset value (the low
# bits of ring_base, for example), and Verilator would give it a random one.
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# No cell may be left unmapped, and no net undriven, because either would
# read as a constant in simulation.
select -assert-none t:\$*
check -assert

# OUTPUT
tee -o $build_dir/units/$unit.stat stat
write_verilog -noattr -noexpr $build_dir/units/$unit.v
