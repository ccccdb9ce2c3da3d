# TOP-LEVEL TESTS
# Every top-level test runs on one of two shared builds of the testbench,
# so the design is compiled once per configuration.
TOP_SRC := dv/tb/imd_tb_if.sv dv/tb/imd_tb_pkg.sv dv/tb/imd_tb_tests.sv \
  dv/tb/imd_tb_rm_check.sv dv/tb/imd_tb_top.sv \
  dv/model/imd_model.c dv/model/imd_model_dpi.c dv/model/imd_image.c dv/model/imd_walk.c \
  dv/model/imd_naive.c
TOP_ARGS := -CFLAGS -I$(CURDIR)/dv/model

# build name, file list
define topbuild
$(BUILD)/$(1)/Vimd_tb_top: $(TOP_SRC) $(wildcard rtl/*.sv rtl/*.f dv/model/*.h) | $(BUILD)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VSIM_FLAGS) --top-module imd_tb_top -Mdir $(BUILD)/$(1) $(TOP_ARGS) -f $(2) $(TOP_SRC) \
	  > $(BUILD)/$(1)/build.log 2>&1 || { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
endef

# test name, build name, seed, run arguments
define toptest
$(eval $(call vrun,$(1),$(2),Vimd_tb_top,600,$(3),$(4)))
endef

$(eval $(call topbuild,top_build_small,$(RTL_SMALL)))
$(eval $(call topbuild,top_build_full,$(RTL_FULL)))

$(eval $(call toptest,top_single,top_build_small,1,+TEST=single))
$(eval $(call toptest,top_interleave,top_build_small,2,+TEST=interleave))
$(eval $(call toptest,top_span,top_build_small,3,+TEST=span))
$(eval $(call toptest,top_deep,top_build_small,4,+TEST=deep))
$(eval $(call toptest,top_gap,top_build_small,5,+TEST=gap))
$(eval $(call toptest,top_gap_settled,top_build_small,5,+TEST=gap +GAP_WAIT=100))
$(eval $(call toptest,top_zero_len,top_build_small,6,+TEST=zero_len))
$(eval $(call toptest,top_reopen,top_build_small,7,+TEST=reopen))
$(eval $(call toptest,top_stall,top_build_small,8,+TEST=stall))
$(eval $(call toptest,top_malformed,top_build_small,9,+TEST=malformed))
$(eval $(call toptest,top_loops,top_build_small,10,+TEST=loops))
$(eval $(call toptest,top_axi_err,top_build_small,11,+TEST=axi_err))
$(eval $(call toptest,top_rec_cap,top_build_small,12,+TEST=rec_cap))
$(eval $(call toptest,top_overlap,top_build_small,13,+TEST=overlap))
$(eval $(call toptest,top_slow_b,top_build_small,14,+TEST=slow_b))
$(eval $(call toptest,top_reset,top_build_small,15,+TEST=reset))
$(eval $(call toptest,top_long,top_build_small,16,+TEST=long))
$(eval $(call toptest,top_random_1,top_build_small,101,+TEST=random))
$(eval $(call toptest,top_random_2,top_build_small,202,+TEST=random))
$(eval $(call toptest,top_random_3,top_build_small,303,+TEST=random))
$(eval $(call toptest,top_full_smoke,top_build_full,17,+TEST=full_smoke))
