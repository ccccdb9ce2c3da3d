# Ingress unit tests with the segment buffer, reduced and full configuration
INGRESS_SRC := rtl/imd_pkg.sv rtl/imd_ram_sp.sv rtl/imd_ram_1r1w.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv \
  rtl/imd_segbuf_freelist.sv rtl/imd_segbuf.sv rtl/imd_ingress_admit.sv rtl/imd_ingress_cut.sv \
  rtl/imd_ingress.sv \
  dv/unit/ingress/tb_ingress.sv

$(eval $(call vtest,ingress_small,tb_ingress,$(INGRESS_SRC),+define+IMD_SMALL,1,))
$(eval $(call vtest,ingress_small_seed2,tb_ingress,$(INGRESS_SRC),+define+IMD_SMALL,2,))
$(eval $(call vtest,ingress_full,tb_ingress,$(INGRESS_SRC),,3,))
$(eval $(call vtest,ingress_return_small,tb_ingress,$(INGRESS_SRC),+define+IMD_SMALL,4,+mode=return))
$(eval $(call vtest,ingress_return_full,tb_ingress,$(INGRESS_SRC),,5,+mode=return))
$(eval $(call vtest,ingress_overload_small,tb_ingress,$(INGRESS_SRC),+define+IMD_SMALL,6,+mode=overload))
$(eval $(call vtest,ingress_floors_small,tb_ingress,$(INGRESS_SRC),+define+IMD_SMALL,7,+mode=floors))
$(eval $(call vtest,ingress_floors_full,tb_ingress,$(INGRESS_SRC),,8,+mode=floors))

# Extra seed, outside CI
LONG_TESTS += ingress_small_seed2
