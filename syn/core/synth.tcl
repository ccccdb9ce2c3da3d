# Rule memory with its crossbars, mapped to the ASAP7 slow corner with the
# fakeram macros as black boxes. Arguments: build folder, top module, then
# the source files.
yosys -import

set build_dir [lindex $argv 0]
set top_name  [lindex $argv 1]
set sources   [lrange $argv 2 end]
set script_dir [file dirname [file normalize [info script]]]

set cell_libs [lsort [glob $build_dir/lib/asap7sc7p5t_*.lib]]
set seq_lib   [lindex [glob $build_dir/lib/asap7sc7p5t_SEQ_*.lib] 0]

# abc reads the Liberty files directly. The merged SCL cache was at times
# written short on this machine, and abc then failed with status B.
libcache -scl -disable

# READ
foreach lib $cell_libs {
  read_liberty -lib $lib
}
foreach lib $::env(CORE_RAM_LIB) {
  read_liberty -lib $lib
}
read_slang -D SYNTHESIS -D IMD_FAKERAM --top $top_name {*}$sources
hierarchy -check -top $top_name

# GENERIC SYNTHESIS
synth -top $top_name -flatten
opt_clean -purge

# MAPPING
# Cells the platform keeps out of synthesis
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
dfflibmap -liberty $seq_lib {*}$dont_use
abc -D 2222 -script $script_dir/abc.script -constr $script_dir/abc.constr {*}$lib_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# OUTPUT
tee -o $build_dir/stat.txt stat -liberty [lindex $cell_libs 0]
write_verilog -noattr -noexpr $build_dir/netlist.v
