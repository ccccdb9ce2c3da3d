# Segment buffer unit tests, reduced and full configuration
SEGBUF_SRC := rtl/imd_pkg.sv rtl/imd_ram_sp.sv rtl/imd_ram_1r1w.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv \
  rtl/imd_segbuf_freelist.sv rtl/imd_segbuf.sv dv/unit/segbuf/tb_segbuf.sv

$(eval $(call vtest,segbuf_small,tb_segbuf,$(SEGBUF_SRC),+define+IMD_SMALL,1,))
$(eval $(call vtest,segbuf_full,tb_segbuf,$(SEGBUF_SRC),,2,))
