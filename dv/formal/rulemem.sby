[options]
mode prove
depth 10
timeout 600

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL imd_pkg.sv imd_ram_sp.sv imd_bank.sv imd_xbar.sv imd_xbar_rsp.sv imd_rulemem.sv imd_formal_rulemem.sv --top imd_formal_rulemem
prep -top imd_formal_rulemem
chformal -assert -remove c:*grant_wait_bounded c:*grant_wait_period %u

[files]
rtl/imd_pkg.sv
rtl/imd_ram_sp.sv
rtl/imd_bank.sv
rtl/imd_xbar.sv
rtl/imd_xbar_rsp.sv
rtl/imd_rulemem.sv
dv/formal/imd_formal_rulemem.sv
