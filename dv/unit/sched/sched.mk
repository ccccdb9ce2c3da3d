# Tenant scheduler unit tests. SCHED_SRC selects the implementation under test.
SCHED_SRC ?= rtl/imd_sched.sv
SCHED_TB_SRC := rtl/imd_pkg.sv rtl/imd_ram_sp.sv rtl/imd_ram_1r1w.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv rtl/imd_sched_pick.sv \
  $(SCHED_SRC) dv/unit/sched/tb_sched.sv
FAST_BENCHES += tb_sched

$(eval $(call vtest,sched_random,tb_sched,$(SCHED_TB_SRC),+define+IMD_SMALL,21,+mode=random +segs=3000))
$(eval $(call vtest,sched_random_noreads,tb_sched,$(SCHED_TB_SRC),+define+IMD_SMALL,23,+mode=random +segs=3000 +noreads))
$(eval $(call vtest,sched_reserve,tb_sched,$(SCHED_TB_SRC),+define+IMD_SMALL,22,+mode=reserve))
$(eval $(call vtest,sched_share,tb_sched,$(SCHED_TB_SRC),+define+IMD_SMALL,24,+mode=share))
$(eval $(call vtest,sched_limits,tb_sched,$(SCHED_TB_SRC),+define+IMD_SMALL,25,+mode=limits +segs=1500))
$(eval $(call vtest,sched_round,tb_sched,$(SCHED_TB_SRC),+define+IMD_SMALL,26,+mode=round))
