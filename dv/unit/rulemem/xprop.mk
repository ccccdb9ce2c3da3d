# Response crossbar in a four-state simulator, reduced and full configuration
# Verilator reads an index past the end of an array as zero, where the
# language gives X, so only this bench sees such a read.
IVERILOG ?= iverilog
XPROP_RTL := rtl/imd_pkg.sv rtl/imd_xbar_rsp.sv
XPROP_TB  := dv/unit/rulemem/tb_xbar_rsp_xprop.sv

# Name, defines, seed, run arguments
define xprop_test
$(BUILD)/$(1)_bin/tb_xbar_rsp_xprop.vvp: $(XPROP_RTL) $(XPROP_TB) dv/unit/rulemem/xprop_src.py | $(BUILD)
	@mkdir -p $(BUILD)/$(1)_bin/src
	python3 dv/unit/rulemem/xprop_src.py --out $(BUILD)/$(1)_bin/src --package rtl/imd_pkg.sv \
	  $(XPROP_RTL) $(XPROP_TB) > $(BUILD)/$(1)_bin/build.log 2>&1 \
	  && $(IVERILOG) -g2012 -gno-assertions -Wall -Wno-timescale $(2) -s tb_xbar_rsp_xprop -o $$@ \
	  $(addprefix $(BUILD)/$(1)_bin/src/,$(notdir $(XPROP_RTL) $(XPROP_TB))) >> $(BUILD)/$(1)_bin/build.log 2>&1 \
	  || { cat $(BUILD)/$(1)_bin/build.log; rm -f $$@; exit 1; }
$(eval $(call vrun,$(1),$(1)_bin,tb_xbar_rsp_xprop.vvp,60,$(3),+seed=$(3) $(4)))
endef

$(eval $(call xprop_test,rulemem_xprop_small,-DIMD_SMALL,1,+cycles=3000))
$(eval $(call xprop_test,rulemem_xprop_full,,1,+cycles=300))
