# GATE-LEVEL SIMULATION
# The units of the reduced imd_top are mapped to ASAP7 cells one by one and
# joined under a netlist of imd_top's own logic, because the flattened
# reduced imd_top ran out of memory. Every RAM wrapper stays a black box,
# simulated by its own RTL over the macro models of dv/macros/. top_single
# runs in Verilator on the netlist with every cell replaced by its function
# in the Liberty files, and the reset check starts the netlist from X in
# Icarus on the platform's own cell models. Both builds are large, so they run
# without coverage, on GLS_JOBS cores, and only once GLS_MEMORY_MB of memory
# is free.
FLOW_HOME    ?= /opt/orfs/flow
GLS_BUILD    := $(BUILD)/gls
GLS_LIBDIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_CELLDIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
                SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123
GLS_CELL_SIM := $(filter-out %/dff.v %/empty.v,$(wildcard $(GLS_CELLDIR)/*.v))
GLS_TB_SRC   := dv/tb/imd_tb_if.sv dv/tb/imd_tb_cover_pkg.sv dv/tb/imd_tb_pkg.sv dv/tb/imd_tb_tests.sv \
                dv/tb/imd_tb_rm_check.sv syn/gls/imd_gls_rm_check.sv syn/gls/imd_gls_tb_top.sv \
                dv/model/imd_model.c dv/model/imd_model_dpi.c dv/model/imd_image.c dv/model/imd_walk.c \
                dv/model/imd_naive.c
GLS_RAMS     := rtl/imd_ram_1r1w.sv rtl/imd_ram_sp.sv
GLS_MODELS   := dv/macros/fakeram_models.sv
GLS_JOBS     ?= 2
GLS_MEMORY_MB ?= 8000
GLS_GATE     := CI_MEMORY_MB=$(GLS_MEMORY_MB) .ci/memgate
GLS_VFLAGS   := --main --exe --timing --assert --x-initial unique --x-assign unique \
                -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -CFLAGS -std=c++17 \
                --output-split 20000 --output-split-cfuncs 2000 --output-groups 0
GLS_RUN_FLAGS := +verilator+rand+reset+2
# Each run is limited in CPU seconds, and in four times as many wall-clock
# seconds, because on a loaded machine the reset check took 58 of the 60
# wall-clock minutes it was allowed while using 17 minutes of CPU.
GLS_RUN_LIMIT ?= 3600
GLS_UNITS    := imd_sched imd_report imd_cpl imd_regs imd_image imd_flowctx \
                imd_segbuf imd_ingress imd_dma imd_lane imd_rulemem
GLS_TOP_RTL  := rtl/imd_pkg.sv rtl/imd_top.sv $(RTL_SMALL)

.PHONY: gls gls-netlist
gls: $(GLS_BUILD)/single/result $(GLS_BUILD)/reset/result
	@fail=0; for t in single reset; do r=$$(cat $(GLS_BUILD)/$$t/result); \
	  if [ "$$r" = pass ]; then echo "PASS  gls_$$t"; else echo "FAIL  gls_$$t: $$r"; fail=1; fi; done; \
	  [ $$fail -eq 0 ] || { echo "make gls: failures"; exit 1; }

gls-netlist: $(GLS_BUILD)/imd_top.v

# The standard-cell libraries are unpacked into the build folder only.
$(GLS_BUILD)/lib/.done:
	@mkdir -p $(GLS_BUILD)/lib
	@for l in $(GLS_CELLS); do f=$(GLS_LIBDIR)/asap7sc7p5t_$$l.lib; \
	  if [ -f $$f.gz ]; then zcat $$f.gz > $(GLS_BUILD)/lib/asap7sc7p5t_$$l.lib; \
	  else cp $$f $(GLS_BUILD)/lib/; fi; done
	@touch $@

# A unit netlist depends on the unit's own sources alone, as in make synth
define gls_unit
$(GLS_BUILD)/units/$(1).v: $(shell syn/synth/sources.sh $(1)) $(RTL_SMALL) syn/gls/unit.tcl \
                           $(GLS_BUILD)/lib/.done
	@mkdir -p $(GLS_BUILD)/units
	$(YOSYS) -q -l $(GLS_BUILD)/units/$(1).log -c syn/gls/unit.tcl -- $(GLS_BUILD) $(RTL_SMALL) $(1)
endef
$(foreach u,$(GLS_UNITS),$(eval $(call gls_unit,$(u))))

# imd_top's own logic, with every unit as a cell
$(GLS_BUILD)/top/imd_top.v: $(GLS_TOP_RTL) $(foreach u,$(GLS_UNITS),rtl/$(u).sv) syn/synth/top.tcl $(GLS_BUILD)/lib/.done
	@mkdir -p $(GLS_BUILD)/top
	IMD_ROOT=$(CURDIR) IMD_UNITS="$(GLS_UNITS)" IMD_OUT=$(GLS_BUILD)/top IMD_DEFINES="-D IMD_SMALL" \
	  IMD_CELL_LIBS="$$(ls $(GLS_BUILD)/lib/asap7sc7p5t_*.lib)" \
	  $(YOSYS) -q -l $(GLS_BUILD)/top/yosys.log -c syn/synth/top.tcl

$(GLS_BUILD)/imd_top.v: $(GLS_BUILD)/top/imd_top.v $(foreach u,$(GLS_UNITS),$(GLS_BUILD)/units/$(u).v) \
                        syn/gls/link.tcl
	$(YOSYS) -q -l $(GLS_BUILD)/link.log -c syn/gls/link.tcl -- $(GLS_BUILD) $(GLS_UNITS)

# Verilator takes the netlist with every cell replaced by its Liberty
# function, because the netlist of cell instances took 10.8 GB and had not
# finished after 26 minutes.
$(GLS_BUILD)/imd_top_cells.v: $(GLS_BUILD)/imd_top.v syn/gls/expand.tcl
	$(YOSYS) -q -l $(GLS_BUILD)/expand.log -c syn/gls/expand.tcl -- $(GLS_BUILD) $(GLS_UNITS)

# TOP-LEVEL TEST ON THE NETLIST
# Verilator exits before the C++ build starts, so that its memory is free
# for the compilers.
$(GLS_BUILD)/sim/Vimd_gls_tb_top: $(GLS_BUILD)/imd_top_cells.v $(GLS_TB_SRC) $(GLS_RAMS) \
                                  $(GLS_MODELS) $(wildcard dv/tb/imd_tb_tests_*.sv dv/model/*.h)
	@mkdir -p $(GLS_BUILD)/sim
	$(GLS_GATE) $(VERILATOR) $(GLS_VFLAGS) --top-module imd_gls_tb_top -Mdir $(GLS_BUILD)/sim $(TOP_ARGS) \
	  +define+IMD_SMALL +define+IMD_FAKERAM +define+IMD_GLS rtl/imd_pkg.sv $(GLS_MODELS) $(GLS_RAMS) \
	  $(GLS_BUILD)/imd_top_cells.v $(GLS_TB_SRC) > $(GLS_BUILD)/sim/build.log 2>&1 \
	  && $(GLS_GATE) $(MAKE) -C $(GLS_BUILD)/sim -f Vimd_gls_tb_top.mk -j $(GLS_JOBS) $(VSIM_MAKE) \
	  >> $(GLS_BUILD)/sim/build.log 2>&1 || { tail -n 40 $(GLS_BUILD)/sim/build.log; exit 1; }

$(GLS_BUILD)/single/result: $(GLS_BUILD)/sim/Vimd_gls_tb_top
	@mkdir -p $(GLS_BUILD)/single
	@cd $(GLS_BUILD)/single && ( ulimit -t $(GLS_RUN_LIMIT) && exec timeout $$(( 4 * $(GLS_RUN_LIMIT) )) \
	  ../sim/Vimd_gls_tb_top $(GLS_RUN_FLAGS) +verilator+seed+1 +TEST=single ) > run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" run.log && ! grep -qE "%Error|%Fatal|ASSERT|FAILED" run.log; \
	  then echo pass > result; else echo "fail (exit $$rc)" > result; fi
	@echo "gls_single: $$(cat $@)"

# RESET FROM X
# A port width that differs between the netlist and the testbench stops the
# build, because Icarus would only pad or cut it. The RAM wrappers are
# compiled with SYNTHESIS defined, because Icarus does not take their
# concurrent assertions.
$(GLS_BUILD)/reset/sim.vvp: $(GLS_BUILD)/imd_top.v syn/gls/imd_gls_reset_tb.sv $(GLS_RAMS) $(GLS_MODELS)
	@mkdir -p $(GLS_BUILD)/reset
	$(GLS_GATE) iverilog -g2012 -DSYNTHESIS -DIMD_FAKERAM -o $@ -s imd_gls_reset_tb syn/gls/imd_gls_reset_tb.sv \
	  $(GLS_MODELS) $(GLS_RAMS) $(GLS_BUILD)/imd_top.v $(GLS_CELL_SIM) > $(GLS_BUILD)/reset/build.log 2>&1 \
	  || { tail -n 40 $(GLS_BUILD)/reset/build.log; exit 1; }
	@if grep -qiE "expects [0-9]+ bit" $(GLS_BUILD)/reset/build.log; then \
	  grep -iE "expects [0-9]+ bit" $(GLS_BUILD)/reset/build.log | head; rm -f $@; exit 1; fi

$(GLS_BUILD)/reset/result: $(GLS_BUILD)/reset/sim.vvp
	@cd $(GLS_BUILD)/reset && ( ulimit -t $(GLS_RUN_LIMIT) && exec timeout $$(( 4 * $(GLS_RUN_LIMIT) )) \
	  vvp -n sim.vvp ) > run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" run.log && ! grep -qE "ERROR|FAILED" run.log; \
	  then echo pass > result; else echo "fail (exit $$rc)" > result; fi
	@echo "gls_reset: $$(cat $@)"
