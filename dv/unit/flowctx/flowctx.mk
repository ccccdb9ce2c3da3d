# Flow context store unit tests
FLOWCTX_SRC := rtl/imd_pkg.sv rtl/imd_ram_sp.sv rtl/imd_ram_1r1w.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv \
  rtl/imd_flowctx_stamp.sv rtl/imd_flowctx_pins.sv rtl/imd_flowctx_hdr.sv \
  rtl/imd_flowctx_gen.sv rtl/imd_flowctx.sv dv/unit/flowctx/tb_flowctx.sv
# The bench's initial process is a long C++ coroutine, which gcc builds in
# about half the time at -O0. The runs are short either way.
FLOWCTX_CC := -CFLAGS -O0

$(eval $(call vtest,flowctx_random,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL,11,+mode=random))
$(eval $(call vtest,flowctx_directed,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL,12,+mode=directed))
$(eval $(call vtest,flowctx_gen2,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL -GGenW=2,13,+mode=random))
$(eval $(call vtest,flowctx_gen2_directed,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL -GGenW=2,14,+mode=directed))
$(eval $(call vtest,flowctx_full,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC),15,+mode=random +segs=1500))
$(eval $(call vtest,flowctx_rate,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL,16,+mode=rate))
$(eval $(call vtest,flowctx_epoch1,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL -GEpochW=1,17,+mode=random))
$(eval $(call vtest,flowctx_epoch1_directed,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL -GEpochW=1,18,+mode=directed))
$(eval $(call vtest,flowctx_migrate,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL,19,+mode=migrate))
$(eval $(call vtest,flowctx_epoch1_migrate,tb_flowctx,$(FLOWCTX_SRC),$(FLOWCTX_CC) +define+IMD_SMALL -GEpochW=1,20,+mode=migrate))
