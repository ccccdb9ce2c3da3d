CPL_TB_SRC := rtl/imd_pkg.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv rtl/imd_ram_1r1w.sv \
  rtl/imd_cpl_pick.sv rtl/imd_cpl_drop.sv rtl/imd_cpl.sv dv/unit/cpl/tb_imd_cpl.sv

$(eval $(call vtest,cpl_unit,tb_imd_cpl,$(CPL_TB_SRC),,1,))
$(eval $(call vtest,cpl_unit_seed2,tb_imd_cpl,$(CPL_TB_SRC),,2,))
$(eval $(call vtest,cpl_unit_full,tb_imd_cpl,$(CPL_TB_SRC),+define+TB_FULL,3,))
$(eval $(call vtest,cpl_unit_seed4,tb_imd_cpl,$(CPL_TB_SRC),,4,))

# Extra seeds, outside CI
LONG_TESTS += cpl_unit_seed2 cpl_unit_seed4
