# Tenant scheduler unit tests. SCHED_SRC selects the implementation under test.
SCHED_SRC ?= rtl/imd_sched.sv
SCHED_TB_SRC := rtl/imd_pkg.sv rtl/imd_ram_sp.sv rtl/imd_ram_1r1w.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv \
  $(SCHED_SRC) dv/unit/sched/tb_sched.sv

$(eval $(call vtest,sched_random,tb_sched,$(SCHED_TB_SRC),+define+IMD_SMALL,21,+mode=random +segs=3000))
$(eval $(call vtest,sched_reserve,tb_sched,$(SCHED_TB_SRC),+define+IMD_SMALL,22,+mode=reserve))
