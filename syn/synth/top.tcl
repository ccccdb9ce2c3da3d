# Netlist of imd_top alone, with every unit as a cell of the name its own
# synthesis run gives it. Environment: IMD_ROOT, IMD_UNITS, IMD_OUT (folder),
# IMD_CELL_LIBS (unpacked Liberty files for the glue logic) and, optionally,
# IMD_DEFINES (extra defines, such as -D IMD_SMALL).
yosys -import

set root     $::env(IMD_ROOT)
set units    $::env(IMD_UNITS)
set out_dir  $::env(IMD_OUT)
set libs     $::env(IMD_CELL_LIBS)
set defines  [expr {[info exists ::env(IMD_DEFINES)] ? $::env(IMD_DEFINES) : {}}]

# UNIT STUBS
# Each stub keeps the unit's parameters and port list and drops its body, so
# that the ports are flattened exactly as in the unit's own run.
file mkdir $out_dir/stubs
set stubs {}
foreach unit $units {
  set source [open $root/rtl/$unit.sv]
  set stub_name $out_dir/stubs/$unit.sv
  set stub [open $stub_name w]
  set inside 0
  while {[gets $source line] >= 0} {
    if {[regexp "^module $unit\\M" $line]} {
      set inside 1
    }
    if {$inside} {
      puts $stub $line
      if {[regexp {^\s*\);} $line]} {
        break
      }
    }
  }
  close $source
  if {!$inside} {
    error "no module $unit in rtl/$unit.sv"
  }
  puts $stub "endmodule"
  close $stub
  lappend stubs $stub_name
}

# READ
foreach lib $libs {
  read_liberty -lib $lib
}
read_slang -D SYNTHESIS -D IMD_FAKERAM {*}$defines --keep-hierarchy --top imd_top \
  $root/rtl/imd_pkg.sv {*}$stubs $root/rtl/imd_top.sv
hierarchy -check -top imd_top

# UNIT CELLS
# A unit is elaborated once for each instance, as imd_<unit>$imd_top.<path>.
# The unit runs use the default parameters, which imd_top passes, so every
# instance takes the unit's own name. The lanes differ only in LaneIdx,
# which appears in simulation messages alone.
foreach unit $units {
  set elaborated [tee -q -s result.string select -list-mod "$unit\$*"]
  if {[llength $elaborated] == 0} {
    error "imd_top has no instance of $unit"
  }
  chtype -set $unit "imd_top/t:$unit\$*"
  yosys rename [lindex $elaborated 0] $unit
  foreach module [lrange $elaborated 1 end] {
    delete "=$module"
  }
  blackbox $unit
}
hierarchy -check -top imd_top

# PORT CHECK
# Every unit's ports as this netlist connects them, for the comparison with
# the port list of the unit's own netlist.
select {*}[lmap unit $units {string cat = $unit}]
write_verilog -noattr -blackboxes -selected -nohex -nodec $out_dir/unit_ports.v
select -clear

# GLUE LOGIC
synth -top imd_top -run :fine
synth -top imd_top -run fine:check
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
dfflibmap {*}$lib_args {*}$dont_use
abc {*}$lib_args {*}$dont_use
setundef -zero
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
tee -o $out_dir/stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -noattr -nohex -nodec $out_dir/imd_top.v
