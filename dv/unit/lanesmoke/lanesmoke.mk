# LANE SMOKE TESTS
LANESMOKE_SRC := rtl/imd_pkg.sv rtl/imd_ram_1r1w.sv rtl/imd_rr_arb.sv \
  rtl/imd_lane_issue.sv rtl/imd_lane_window.sv rtl/imd_lane_end.sv rtl/imd_lane_rank.sv \
  rtl/imd_lane_path.sv rtl/imd_lane_step.sv rtl/imd_lane_ctx.sv rtl/imd_outwalk.sv rtl/imd_lane.sv \
  dv/unit/lanesmoke/lanesmoke_pkg.sv dv/unit/lanesmoke/tb_lanesmoke.sv
FAST_BENCHES += tb_lanesmoke

$(eval $(call vtest,lanesmoke_small,tb_lanesmoke,$(LANESMOKE_SRC),+define+IMD_SMALL,1,+test=all))
$(eval $(call vtest,lanesmoke_full,tb_lanesmoke,$(LANESMOKE_SRC),,7,+test=all))
$(eval $(call vtest,lanesmoke_full_fast,tb_lanesmoke,$(LANESMOKE_SRC),,3,+test=all +fast))

# Four contexts, fewer than the request slots of the full lane
$(eval $(call vtest,lanesmoke_ctx4,tb_lanesmoke,$(LANESMOKE_SRC),+define+IMD_SMALL -GLaneCtx=4,2,+test=all))
