rtl/imd_pkg.sv
rtl/imd_ram_sp.sv
rtl/imd_ram_1r1w.sv
rtl/imd_fifo.sv
rtl/imd_rr_arb.sv
rtl/imd_segbuf_freelist.sv
rtl/imd_segbuf.sv
rtl/imd_ingress_admit.sv
rtl/imd_ingress_cut.sv
rtl/imd_ingress.sv
rtl/imd_flowctx_stamp.sv
rtl/imd_flowctx_pins.sv
rtl/imd_flowctx_hdr.sv
rtl/imd_flowctx_gen.sv
rtl/imd_flowctx.sv
rtl/imd_sched_pick.sv
rtl/imd_sched.sv
rtl/imd_lane_issue.sv
rtl/imd_lane_window.sv
rtl/imd_outwalk.sv
rtl/imd_lane_end.sv
rtl/imd_lane_rank.sv
rtl/imd_lane_path.sv
rtl/imd_lane_step.sv
rtl/imd_lane_ctx.sv
rtl/imd_lane.sv
rtl/imd_bank.sv
rtl/imd_xbar.sv
rtl/imd_xbar_rsp.sv
rtl/imd_rulemem.sv
rtl/imd_report_drop.sv
rtl/imd_report_take.sv
rtl/imd_report.sv
rtl/imd_dma.sv
rtl/imd_image_load.sv
rtl/imd_image.sv
rtl/imd_cpl_pick.sv
rtl/imd_cpl_drop.sv
rtl/imd_cpl.sv
rtl/imd_counter_bank.sv
rtl/imd_counters.sv
rtl/imd_regs.sv
rtl/imd_top.sv
