[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL imd_rr_arb.sv imd_formal_arb.sv --top imd_formal_arb
prep -top imd_formal_arb

[files]
rtl/imd_rr_arb.sv
dv/formal/imd_formal_arb.sv
