[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL imd_ingress_admit.sv imd_formal_admit.sv --top imd_formal_admit
prep -top imd_formal_admit

[files]
rtl/imd_ingress_admit.sv
dv/formal/imd_formal_admit.sv
