[options]
mode prove
depth 24
timeout 300

[engines]
abc pdr
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -G Tenants=2 -G Pieces=2 imd_pkg.sv imd_ram_1r1w.sv imd_rr_arb.sv imd_sched_pick.sv imd_sched.sv imd_formal_sched.sv --top imd_formal_sched
prep -top imd_formal_sched
flatten
cutpoint w:u_sched.credit w:u_sched.lend_ok
chformal -assert -remove c:* c:*round_wait_bounded %d

[files]
rtl/imd_pkg.sv
rtl/imd_ram_1r1w.sv
rtl/imd_rr_arb.sv
rtl/imd_sched_pick.sv
rtl/imd_sched.sv
dv/formal/imd_formal_sched.sv
