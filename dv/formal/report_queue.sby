[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL imd_pkg.sv imd_fifo.sv imd_rr_arb.sv imd_ram_1r1w.sv imd_formal_report_drop.sv imd_report_take.sv imd_report.sv imd_formal_report.sv --top imd_formal_report
prep -top imd_formal_report
chformal -assert -remove t:$check c:*entry_* c:*used_* %u c:*held_tracks_used %u c:*enq_with_room %u c:*handed_after_read %u c:*burst_queue_order %u c:*burst_fifo_pointers %u c:*burst_from_handed %u c:*one_burst_per_tenant %u c:*flush_in_queue %u c:*stage_discards_flush %u c:*stage_clears_flush %u c:*stage_in_queue %u c:*queue_in_range %u %d
flatten
cutpoint w:u_report.ring_en_q w:u_report.ring_err_q w:u_report.rebase_q w:u_report.credit_q w:u_report.ring_hold_q w:u_report.age_q w:u_report.wr_pend_q w:u_report.fail_pend_q w:u_report.disc_pend_q w:u_report.wr_out_q w:u_report.s2_credit_q w:u_report.s2_wrap_q w:u_report.s2_page_q w:u_report.s2_quantum_q w:u_report.u_take.credit_q w:u_report.u_take.surplus_q w:u_report.u_take.g_deficit[*].deficit_q

[files]
rtl/imd_pkg.sv
rtl/imd_fifo.sv
rtl/imd_rr_arb.sv
rtl/imd_ram_1r1w.sv
dv/formal/imd_formal_report_drop.sv
rtl/imd_report_take.sv
rtl/imd_report.sv
dv/formal/imd_formal_report.sv
