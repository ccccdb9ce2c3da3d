[options]
mode prove
depth 14
timeout 600

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL imd_pkg.sv imd_xbar.sv imd_formal_xbar_grant.sv -G NumLanes=4 --top imd_formal_xbar_grant
prep -top imd_formal_xbar_grant
chformal -assert -remove t:$check c:*grant_wait_bounded c:*priority_one_lane %u c:*grant_wait_period %u %d

[files]
rtl/imd_pkg.sv
rtl/imd_xbar.sv
dv/formal/imd_formal_xbar_grant.sv
