REPORT_TB_SRC := rtl/imd_pkg.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv rtl/imd_ram_1r1w.sv \
  rtl/imd_report_drop.sv rtl/imd_report_take.sv rtl/imd_report.sv dv/unit/report/tb_imd_report.sv

$(eval $(call vtest,report_unit,tb_imd_report,$(REPORT_TB_SRC),,1,))
$(eval $(call vtest,report_unit_seed2,tb_imd_report,$(REPORT_TB_SRC),,2,))
$(eval $(call vtest,report_unit_full,tb_imd_report,$(REPORT_TB_SRC),+define+TB_FULL,3,))
