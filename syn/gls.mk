# GATE-LEVEL SIMULATION
# The reduced imd_top is mapped to the ASAP7 cells with the RAM macros as
# black boxes. top_single runs on the netlist in Verilator, with cell models
# that yosys writes from the Liberty files, and the reset check starts the
# netlist from X in Icarus on the platform's own cell models. The units are
# mapped one by one and joined under a netlist of imd_top's own logic,
# because the flattened reduced imd_top ran out of memory.
FLOW_HOME    ?= /opt/orfs/flow
GLS_BUILD    := $(BUILD)/gls
GLS_LIBDIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_CELLDIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_RAM_LIB  := $(foreach m,fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
                fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64,$(GLS_LIBDIR)/$(m).lib)
GLS_CELLS    := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
                SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123
GLS_CELL_SIM := $(filter-out %/dff.v %/empty.v,$(wildcard $(GLS_CELLDIR)/*.v))
GLS_TB_SRC   := dv/tb/imd_tb_if.sv dv/tb/imd_tb_cover_pkg.sv dv/tb/imd_tb_pkg.sv dv/tb/imd_tb_tests.sv syn/gls/imd_gls_tb_top.sv \
                dv/model/imd_model.c dv/model/imd_model_dpi.c dv/model/imd_image.c dv/model/imd_walk.c \
                dv/model/imd_naive.c
GLS_MODELS   := dv/macros/fakeram_models.sv
GLS_UNITS    := imd_sched imd_report imd_cpl imd_regs imd_image imd_flowctx \
                imd_segbuf imd_ingress imd_dma imd_lane imd_rulemem
GLS_RTL      := $(wildcard rtl/*.sv rtl/*.f)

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

$(GLS_BUILD)/units/%.v: $(GLS_RTL) syn/gls/unit.tcl $(GLS_BUILD)/lib/.done
	@mkdir -p $(GLS_BUILD)/units
	GLS_RAM_LIB="$(GLS_RAM_LIB)" $(YOSYS) -q -l $(GLS_BUILD)/units/$*.log -c syn/gls/unit.tcl -- \
	  $(GLS_BUILD) $(RTL_SMALL) $*

# imd_top's own logic, with every unit as a cell
$(GLS_BUILD)/top/imd_top.v: $(GLS_RTL) syn/synth/top.tcl $(GLS_BUILD)/lib/.done
	@mkdir -p $(GLS_BUILD)/top
	IMD_ROOT=$(CURDIR) IMD_UNITS="$(GLS_UNITS)" IMD_OUT=$(GLS_BUILD)/top IMD_DEFINES="-D IMD_SMALL" \
	  IMD_CELL_LIBS="$$(ls $(GLS_BUILD)/lib/asap7sc7p5t_*.lib)" \
	  $(YOSYS) -q -l $(GLS_BUILD)/top/yosys.log -c syn/synth/top.tcl

$(GLS_BUILD)/imd_top.v: $(GLS_BUILD)/top/imd_top.v $(foreach u,$(GLS_UNITS),$(GLS_BUILD)/units/$(u).v) \
                        syn/gls/link.tcl
	GLS_RAM_LIB="$(GLS_RAM_LIB)" $(YOSYS) -q -l $(GLS_BUILD)/link.log -c syn/gls/link.tcl -- \
	  $(GLS_BUILD) $(GLS_UNITS)

$(GLS_BUILD)/cells.v: $(GLS_BUILD)/lib/.done
	$(YOSYS) -q -p "$(foreach l,$(GLS_CELLS),read_liberty -ignore_miss_func $(GLS_BUILD)/lib/asap7sc7p5t_$(l).lib;) \
	  write_verilog -noattr $@"

# TOP-LEVEL TEST ON THE NETLIST
$(GLS_BUILD)/sim/Vimd_gls_tb_top: $(GLS_BUILD)/imd_top.v $(GLS_BUILD)/cells.v $(GLS_TB_SRC) $(GLS_MODELS)
	@mkdir -p $(GLS_BUILD)/sim
	$(VERILATOR) $(VSIM_FLAGS) --top-module imd_gls_tb_top -Mdir $(GLS_BUILD)/sim $(TOP_ARGS) +define+IMD_SMALL \
	  rtl/imd_pkg.sv $(GLS_MODELS) $(GLS_BUILD)/cells.v $(GLS_BUILD)/imd_top.v $(GLS_TB_SRC) \
	  > $(GLS_BUILD)/sim/build.log 2>&1 || { tail -n 40 $(GLS_BUILD)/sim/build.log; exit 1; }

$(GLS_BUILD)/single/result: $(GLS_BUILD)/sim/Vimd_gls_tb_top
	@mkdir -p $(GLS_BUILD)/single
	@cd $(GLS_BUILD)/single && timeout 1800 ../sim/Vimd_gls_tb_top $(VRUN_FLAGS) +verilator+seed+1 +TEST=single \
	  > run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" run.log && ! grep -qE "%Error|%Fatal|ASSERT|FAILED" run.log; \
	  then echo pass > result; else echo "fail (exit $$rc)" > result; fi
	@echo "gls_single: $$(cat $@)"

# RESET FROM X
# A port width that differs between the netlist and the testbench stops the
# build, because Icarus would only pad or cut it.
$(GLS_BUILD)/reset/sim.vvp: $(GLS_BUILD)/imd_top.v syn/gls/imd_gls_reset_tb.sv $(GLS_MODELS)
	@mkdir -p $(GLS_BUILD)/reset
	iverilog -g2012 -o $@ -s imd_gls_reset_tb syn/gls/imd_gls_reset_tb.sv $(GLS_MODELS) \
	  $(GLS_BUILD)/imd_top.v $(GLS_CELL_SIM) > $(GLS_BUILD)/reset/build.log 2>&1 \
	  || { tail -n 40 $(GLS_BUILD)/reset/build.log; exit 1; }
	@if grep -qiE "expects [0-9]+ bit" $(GLS_BUILD)/reset/build.log; then \
	  grep -iE "expects [0-9]+ bit" $(GLS_BUILD)/reset/build.log | head; rm -f $@; exit 1; fi

$(GLS_BUILD)/reset/result: $(GLS_BUILD)/reset/sim.vvp
	@cd $(GLS_BUILD)/reset && timeout 1800 vvp -n sim.vvp > run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" run.log && ! grep -qE "ERROR|FAILED" run.log; \
	  then echo pass > result; else echo "fail (exit $$rc)" > result; fi
	@echo "gls_reset: $$(cat $@)"
