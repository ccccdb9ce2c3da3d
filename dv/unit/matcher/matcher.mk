# MATCHER CORE
MATCHER_C   := dv/model/imd_dpi.c dv/model/imd_image.c dv/model/imd_walk.c dv/model/imd_naive.c
MATCHER_RTL := rtl/imd_pkg.sv rtl/imd_ram_sp.sv rtl/imd_ram_1r1w.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv \
  $(wildcard rtl/imd_bank.sv rtl/imd_xbar*.sv rtl/imd_rulemem.sv rtl/imd_outwalk.sv rtl/imd_lane*.sv)
MATCHER_TB  := dv/model/imd_dpi_pkg.sv dv/unit/matcher/matcher_tb_pkg.sv dv/unit/matcher/tb_matcher.sv
MATCHER_SRC := $(MATCHER_RTL) $(MATCHER_TB) $(MATCHER_C)
MATCHER_SMALL := +define+IMD_SMALL -CFLAGS -Wno-unused
FAST_BENCHES  += tb_matcher

# Images with path nodes
$(eval $(call vtest,matcher_path_random,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),21,+mode=random +segments=300))
$(eval $(call vtest,matcher_path_depth63,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),22,+mode=depth63 +segments=120))
$(eval $(call vtest,matcher_overlap,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),23,+mode=overlap +segments=120))
$(eval $(call vtest,matcher_span3,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),24,+mode=span3 +segments=300))
$(eval $(call vtest,matcher_pathloop,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),25,+mode=pathloop +segments=120))
$(eval $(call vtest,matcher_path_failloop,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),26,+mode=failloop +segments=120))
$(eval $(call vtest,matcher_path_badkind,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),27,+mode=badkind +segments=120))
$(eval $(call vtest,matcher_pathcode,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),29,+mode=pathcode +segments=120))
$(eval $(call vtest,matcher_pathcount,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),30,+mode=pathcount +segments=120))
$(eval $(call vtest,matcher_pathptrs,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),31,+mode=pathptrs +segments=120))
$(eval $(call vtest,matcher_pathnext,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),32,+mode=pathnext +segments=120))
$(eval $(call vtest,matcher_slotdeeper,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),35,+mode=slotdeeper +segments=120))
$(eval $(call vtest,matcher_slotrange,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),36,+mode=slotrange +segments=120))
$(eval $(call vtest,matcher_slotkind,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),37,+mode=slotkind +segments=120))
$(eval $(call vtest,matcher_throughput,tb_matcher,$(MATCHER_SRC),,19,+mode=throughput +window=20000))
$(eval $(call vtest,matcher_throughput_min2,tb_matcher,$(MATCHER_SRC),,34,+mode=throughput +window=20000 +min_len=2))

# Bitmap nodes only
$(eval $(call vtest,matcher_random,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),11,+mode=random +segments=300 +paths=0))
$(eval $(call vtest,matcher_depth63,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),12,+mode=depth63 +segments=120 +paths=0))
$(eval $(call vtest,matcher_failloop,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),13,+mode=failloop +segments=120 +paths=0))
$(eval $(call vtest,matcher_faildeeper,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),14,+mode=faildeeper +segments=120 +paths=0))
$(eval $(call vtest,matcher_suffixloop,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),15,+mode=suffixloop +segments=120 +paths=0))
$(eval $(call vtest,matcher_badcont,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),16,+mode=badcont +segments=120 +paths=0))
$(eval $(call vtest,matcher_badids,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),38,+mode=badids +segments=120 +paths=0))
$(eval $(call vtest,matcher_badkind,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),17,+mode=badkind +segments=120 +paths=0))
$(eval $(call vtest,matcher_badrange,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),18,+mode=badrange +segments=120 +paths=0))
$(eval $(call vtest,matcher_toodeep,tb_matcher,$(MATCHER_SRC),$(MATCHER_SMALL),39,+mode=toodeep +segments=120 +paths=0))
$(eval $(call vtest,matcher_throughput_short,tb_matcher,$(MATCHER_SRC),,28,+mode=throughput +window=20000 +paths=0 +min_len=2 +max_len=4))

# Four contexts per lane, as in the lane's layout wrapper
MATCHER_CTX4 := $(MATCHER_SMALL) -GLaneCtx=4
$(eval $(call vtest,matcher_path_random_ctx4,tb_matcher,$(MATCHER_SRC),$(MATCHER_CTX4),41,+mode=random +segments=300))
$(eval $(call vtest,matcher_random_ctx4,tb_matcher,$(MATCHER_SRC),$(MATCHER_CTX4),42,+mode=random +segments=300 +paths=0))
$(eval $(call vtest,matcher_depth63_ctx4,tb_matcher,$(MATCHER_SRC),$(MATCHER_CTX4),43,+mode=depth63 +segments=120))

$(eval $(call vtest,image_budget,tb_image_budget,rtl/imd_pkg.sv dv/model/imd_dpi_pkg.sv dv/unit/matcher/tb_image_budget.sv $(MATCHER_C),,20,))
$(eval $(call vtest,image_walk,tb_image_walk,rtl/imd_pkg.sv dv/model/imd_dpi_pkg.sv dv/unit/matcher/tb_image_walk.sv $(MATCHER_C),,33,))
$(eval $(call vtest,image_limits,tb_image_limits,rtl/imd_pkg.sv dv/model/imd_dpi_pkg.sv dv/unit/matcher/tb_image_limits.sv $(MATCHER_C),,34,))

# The throughput runs are the only tests of the full-size matcher build. The
# whole-block throughput is measured in CI by top_throughput, and the matcher
# function by the reduced runs above, so they run outside CI.
LONG_TESTS += matcher_throughput matcher_throughput_min2 matcher_throughput_short
