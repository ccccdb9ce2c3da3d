# FULL-SIZE SYNTHESIS AND TIMING
# The stock OpenROAD flow maps each unit in SYNTH_UNITS to the ASAP7 slow
# corner, and OpenSTA times the netlist before placement. The whole imd_top
# had not reached technology mapping after 27 minutes at 9 GB, so the units are
# synthesized one by one, each timed against its port budgets. The unit
# netlists are then linked under a netlist of imd_top and timed as one
# design, which times every path between units and fails make synth on a
# negative slack.
FLOW_HOME    ?= /opt/orfs/flow
SYNTH_UNITS  ?= imd_sched imd_report imd_cpl imd_regs imd_image imd_flowctx \
                imd_segbuf imd_ingress imd_dma imd_lane imd_rulemem
SYNTH_PATHS  ?= 40
SYNTH_BUILD  := $(abspath $(BUILD))/synth
SYNTH_LIBDIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACROS := fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
                fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_LIBS    = $(wildcard $(SYNTH_LIBDIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
                $(foreach m,$(SYNTH_MACROS),$(SYNTH_LIBDIR)/$(m).lib)
SYNTH_FLOW    = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/synth/config.mk \
                IMD_ROOT=$(CURDIR) IMD_TOP=$(1) WORK_HOME=$(SYNTH_BUILD) FLOW_HOME=$(FLOW_HOME) NUM_CORES=2

SYNTH_TOP    := $(SYNTH_BUILD)/imd_top
SYNTH_COMMIT  = $(shell git describe --always --dirty 2>/dev/null || echo unknown)
SYNTH_NETLIST = $(SYNTH_BUILD)/results/asap7/$(1)/base/1_2_yosys.v

.PHONY: synth synth-budget
synth: $(foreach u,$(SYNTH_UNITS),$(SYNTH_BUILD)/$(u)/timing.rpt) $(SYNTH_TOP)/timing.rpt
	@for u in $(SYNTH_UNITS); do syn/synth/summary.sh $$u $(SYNTH_BUILD) || exit 1; done
	@syn/synth/top_summary.sh $(SYNTH_BUILD)

# WHOLE BLOCK
# imd_top's own netlist holds its glue logic and one cell for each unit
# instance. The Liberty files are unpacked for ABC, which maps the glue.
$(SYNTH_TOP)/imd_top.v: rtl/imd_pkg.sv rtl/imd_top.sv $(foreach u,$(SYNTH_UNITS),rtl/$(u).sv) syn/synth/top.tcl
	@mkdir -p $(SYNTH_TOP)/lib
	@for l in $(SYNTH_LIBS); do case $$l in *.gz) zcat $$l > $(SYNTH_TOP)/lib/$$(basename $$l .gz);; \
	  *) cp $$l $(SYNTH_TOP)/lib/;; esac; done
	IMD_ROOT=$(CURDIR) IMD_UNITS="$(SYNTH_UNITS)" IMD_OUT=$(SYNTH_TOP) \
	  IMD_CELL_LIBS="$$(ls $(SYNTH_TOP)/lib/asap7sc7p5t_*.lib)" \
	  $(YOSYS) -q -l $(SYNTH_TOP)/yosys.log -c syn/synth/top.tcl

# The lane netlist serves all 16 lanes, and OpenSTA links the hierarchy
# without flattening it.
$(SYNTH_TOP)/timing.rpt: $(SYNTH_TOP)/imd_top.v $(foreach u,$(SYNTH_UNITS),$(call SYNTH_NETLIST,$(u))) \
                         syn/synth/top_sta.tcl syn/synth/constraint.sdc
	IMD_TOP_NETLIST=$(SYNTH_TOP)/imd_top.v IMD_UNIT_PORTS=$(SYNTH_TOP)/unit_ports.v \
	  IMD_BUDGET_OUT=$(SYNTH_TOP)/budget IMD_COMMIT=$(SYNTH_COMMIT) \
	  IMD_UNIT_NETLISTS="$(foreach u,$(SYNTH_UNITS),$(u)=$(call SYNTH_NETLIST,$(u)))" \
	  IMD_SDC=syn/synth/constraint.sdc IMD_PATHS=$(SYNTH_PATHS) IMD_LIBS="$(SYNTH_LIBS)" \
	  sta -no_init -exit syn/synth/top_sta.tcl > $@.tmp 2>&1 || { tail -n 30 $@.tmp; exit 1; }
	@mv $@.tmp $@

# PORT BUDGETS
# The linked run writes a budget file for every unit. make synth-budget
# replaces syn/synth/budget/ with them, where the unit runs of make synth and
# the layout SDC read them.
synth-budget: $(SYNTH_TOP)/timing.rpt
	@ls $(SYNTH_TOP)/budget/*.tcl > /dev/null
	@mkdir -p syn/synth/budget
	rm -f syn/synth/budget/*.tcl
	cp $(SYNTH_TOP)/budget/*.tcl syn/synth/budget/
	syn/synth/budget_check.sh $(SYNTH_TOP)/unit_ports.v syn/synth/budget

# A unit netlist depends on the content of its own sources and imd_pkg
# (syn/synth/sources.sh), on the flow settings and on the clock. The stamp
# of source hashes is rewritten only when a hash changes, so a netlist is
# kept across commits, worktrees and copies of the build folder as long as
# the unit's own files are byte for byte the same. The port delays do not
# reach the netlist, because the flow takes only the clock period from the
# SDC, so a new budget retimes a unit without synthesizing it again.
.PHONY: synth-stamps
define synth_unit
$(SYNTH_BUILD)/$(1).sources: synth-stamps
	@mkdir -p $(SYNTH_BUILD)
	@syn/synth/sources.sh $(1) | xargs sha256sum > $$@.tmp
	@if cmp -s $$@.tmp $$@; then rm $$@.tmp; else mv $$@.tmp $$@; fi

$(SYNTH_BUILD)/results/asap7/$(1)/base/1_2_yosys.v: $(SYNTH_BUILD)/$(1).sources syn/synth/config.mk \
                                                    syn/synth/constraint.sdc
	@mkdir -p $(SYNTH_BUILD)
	+$(call SYNTH_FLOW,$(1)) clean_synth > /dev/null
	+$(call SYNTH_FLOW,$(1)) $$@ > $(SYNTH_BUILD)/$(1).log 2>&1 || { tail -n 30 $(SYNTH_BUILD)/$(1).log; exit 1; }

$(SYNTH_BUILD)/$(1)/timing.rpt: $(SYNTH_BUILD)/results/asap7/$(1)/base/1_2_yosys.v syn/synth/sta.tcl \
                                syn/synth/constraint.sdc syn/synth/budget.tcl $(wildcard syn/synth/budget/$(1).tcl)
	@mkdir -p $(SYNTH_BUILD)/$(1)
	IMD_TOP=$(1) IMD_NETLIST=$$< IMD_SDC=syn/synth/constraint.sdc IMD_BUDGET=$(wildcard syn/synth/budget/$(1).tcl) \
	  IMD_PATHS=$(SYNTH_PATHS) IMD_LIBS="$(SYNTH_LIBS)" sta -no_init -exit syn/synth/sta.tcl > $$@.tmp 2>&1
	@mv $$@.tmp $$@
endef
$(foreach u,$(SYNTH_UNITS),$(eval $(call synth_unit,$(u))))
