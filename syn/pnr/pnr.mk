# LAYOUT
# The stock OpenROAD flow places and routes one unit at a time, because the
# whole block is far past what the flow can route here. A unit that is too
# large at full size is laid out at the reduced configuration through its
# wrapper syn/pnr/imd_<unit>_small.sv.
FLOW_HOME ?= /opt/orfs/flow
PNR_UNITS ?= imd_dma imd_cpl_small
PNR_CORES ?= 4
# A layout that was stopped part way resumes from its last finished stage
# with PNR_RESUME=1. The flow does not track config.mk or the port budgets,
# so a fresh run records a checksum of its inputs and a resumed run stops
# unless every input still matches it.
PNR_RESUME ?= 0
PNR_BUILD := $(abspath $(BUILD))/pnr
PNR_RTL   := $(addprefix rtl/,$(notdir $(shell cat $(RTL_FULL))))
PNR_FLOW   = nice $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
             IMD_ROOT=$(CURDIR) IMD_TOP=$(1) WORK_HOME=$(PNR_BUILD) FLOW_HOME=$(FLOW_HOME) \
             NUM_CORES=$(PNR_CORES)
PNR_FINAL  = $(PNR_BUILD)/results/asap7/$(1)/base/6_final.odb
PNR_BUDGET = syn/synth/budget/$(patsubst %_small,%,$(1)).tcl
PNR_INPUTS = $(RTL_FULL) $(PNR_RTL) $(wildcard syn/pnr/$(1).sv syn/pnr/$(1)_fastroute.tcl) syn/pnr/config.mk syn/pnr/constraint.sdc syn/pnr/cts_ports.tcl \
             syn/pnr/macros.tcl syn/pnr/clock_pin.tcl \
             syn/synth/budget.tcl $(wildcard $(call PNR_BUDGET,$(1)))
PNR_STAMP  = $(PNR_BUILD)/$(1).inputs

# A unit is laid out only against a budget file measured on this tree's RTL,
# whose checksum (syn/synth/rtl_sum.sh) the file names.
PNR_BUDGET_CHECK = grep -qx "\# rtl $$$$(syn/synth/rtl_sum.sh)" $(call PNR_BUDGET,$(1)) \
                   || { echo "pnr: $(1): $(call PNR_BUDGET,$(1)) is not from this tree's RTL, run make synth-budget" >&2; exit 1; }

# Every unit is laid out and checked even after another one failed, and the
# target fails at the end naming the units that did. The units run one after
# the other, because one layout can take most of the memory.
.PHONY: pnr
pnr:
	@failed=""; \
	for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory $(PNR_BUILD)/$$u/corners.rpt && syn/pnr/check.sh $(PNR_BUILD) $$u \
	    || failed="$$failed $$u"; \
	done; \
	[ -z "$$failed" ] || { echo "pnr: failed:$$failed" >&2; exit 1; }

define pnr_unit
$(call PNR_FINAL,$(1)): $(call PNR_INPUTS,$(1))
	@mkdir -p $(PNR_BUILD)
	@$(call PNR_BUDGET_CHECK,$(1))
ifeq ($(PNR_RESUME),1)
	@sha256sum --quiet -c $(call PNR_STAMP,$(1)) \
	  || { echo "pnr: $(1): inputs differ from the stopped run, run again without PNR_RESUME" >&2; exit 1; }
	+$(call PNR_FLOW,$(1)) finish >> $(PNR_BUILD)/$(1).log 2>&1 || { tail -n 30 $(PNR_BUILD)/$(1).log; exit 1; }
else
	+$(call PNR_FLOW,$(1)) clean_all > /dev/null
	sha256sum $(call PNR_INPUTS,$(1)) > $(call PNR_STAMP,$(1))
	+$(call PNR_FLOW,$(1)) finish > $(PNR_BUILD)/$(1).log 2>&1 || { tail -n 30 $(PNR_BUILD)/$(1).log; exit 1; }
endif

$(PNR_BUILD)/$(1)/corners.rpt: $(call PNR_FINAL,$(1)) syn/pnr/corners.tcl
	@mkdir -p $(PNR_BUILD)/$(1)
	+$(call PNR_FLOW,$(1)) run RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl RUN_LOG_NAME_STEM=corners \
	  IMD_REPORT=$$@.tmp > /dev/null 2>&1 || { tail -n 30 $(PNR_BUILD)/logs/asap7/$(1)/base/corners.log; exit 1; }
	@mv $$@.tmp $$@
endef
$(foreach u,$(PNR_UNITS),$(eval $(call pnr_unit,$(u))))
