[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL -G NumLanes=4 imd_pkg.sv imd_xbar.sv imd_formal_xbar_starve.sv --top imd_formal_xbar_starve
prep -top imd_formal_xbar_starve
chformal -assert -remove c:*grant_wait_bounded

[files]
rtl/imd_pkg.sv
rtl/imd_xbar.sv
dv/formal/imd_formal_xbar_starve.sv
