[options]
mode prove
depth 10
timeout 600

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -D IMD_FORMAL_CTX_WAIT imd_pkg.sv imd_xbar.sv imd_formal_xbar_grant.sv -G NumLanes=3 -G NumCtx=3 --top imd_formal_xbar_grant
prep -top imd_formal_xbar_grant
chformal -assert -remove t:$check c:*grant_wait_* c:*lead_wait_bounded %u c:*priority_one_lane %u %d

[files]
rtl/imd_pkg.sv
rtl/imd_xbar.sv
dv/formal/imd_formal_xbar_grant.sv
