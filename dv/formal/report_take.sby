[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL imd_pkg.sv imd_rr_arb.sv imd_report_take.sv imd_formal_report_take.sv --top imd_formal_report_take
prep -top imd_formal_report_take

[files]
rtl/imd_pkg.sv
rtl/imd_rr_arb.sv
rtl/imd_report_take.sv
dv/formal/imd_formal_report_take.sv
