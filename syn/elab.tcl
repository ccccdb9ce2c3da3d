# Elaboration check: no latch, no combinational loop, no undriven or
# multiply driven net. Arguments: file list, top module.
yosys -import

set file_list [lindex $argv 0]
set top_name  [lindex $argv 1]

read_slang -D SYNTHESIS -f $file_list --top $top_name
hierarchy -check -top $top_name
yosys proc
flatten
opt_clean

# LATCHES
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# DRIVERS AND LOOPS
check -assert
