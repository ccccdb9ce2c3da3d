# SYNTHESIS TIMING OF THE MATCHER CORE
# Rule memory with both crossbars at full size and lane 0 attached, mapped
# with yosys to the ASAP7 slow corner and timed with OpenSTA before
# placement. CORE_TOP=imd_rulemem times the rule memory alone.
FLOW_HOME    ?= /opt/orfs/flow
CORE_LIBDIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CORE_RAM_LIB := $(foreach m,fakeram7_256x256 fakeregfile_32x46,$(CORE_LIBDIR)/$(m).lib)
CORE_CELLS   := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
                SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123
CORE_TOP     ?= imd_core_syn
CORE_PERIOD  := 2222
CORE_BUILD   := $(BUILD)/core_$(CORE_TOP)
CORE_RTL     := rtl/imd_pkg.sv rtl/imd_ram_sp.sv rtl/imd_bank.sv rtl/imd_xbar.sv \
                rtl/imd_xbar_rsp.sv rtl/imd_rulemem.sv
ifeq ($(CORE_TOP),imd_core_syn)
CORE_RTL     += rtl/imd_ram_1r1w.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv $(wildcard rtl/imd_lane*.sv) \
                rtl/imd_outwalk.sv syn/core/imd_core_syn.sv
endif

.PHONY: synth-core
synth-core: $(CORE_BUILD)/timing.rpt
	@grep -E "^(worst slack|wns|tns)" $(CORE_BUILD)/timing.rpt

# The standard-cell libraries are unpacked into the build folder only.
$(CORE_BUILD)/lib/.done:
	@mkdir -p $(CORE_BUILD)/lib
	@for l in $(CORE_CELLS); do f=$(CORE_LIBDIR)/asap7sc7p5t_$$l.lib; \
	  if [ -f $$f.gz ]; then zcat $$f.gz > $(CORE_BUILD)/lib/asap7sc7p5t_$$l.lib; \
	  else cp $$f $(CORE_BUILD)/lib/; fi; done
	@touch $@

$(CORE_BUILD)/netlist.v: $(CORE_RTL) syn/core/synth.tcl syn/core/abc.script syn/core/abc.constr $(CORE_BUILD)/lib/.done
	CORE_RAM_LIB="$(CORE_RAM_LIB)" $(YOSYS) -q -l $(CORE_BUILD)/synth.log -c syn/core/synth.tcl -- \
	  $(CORE_BUILD) $(CORE_TOP) $(CORE_RTL)

$(CORE_BUILD)/timing.rpt: $(CORE_BUILD)/netlist.v syn/core/sta.tcl
	CORE_RAM_LIB="$(CORE_RAM_LIB)" CORE_BUILD=$(CORE_BUILD) CORE_TOP=$(CORE_TOP) CORE_PERIOD=$(CORE_PERIOD) \
	  sta -no_init -exit syn/core/sta.tcl > $@ 2>&1
