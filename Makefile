# Imaichi-DPI build, lint, elaboration and tests
SHELL     := /bin/bash
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)

RTL_FULL  := rtl/imd.f
RTL_SMALL := rtl/imd_small.f

# Simulation builds: assertions on, random initial state
VSIM_FLAGS := --binary --timing --assert -j $(JOBS) \
  --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  -CFLAGS "-O1 -std=c++17" --output-split 20000 --output-split-cfuncs 2000
VRUN_FLAGS := +verilator+rand+reset+2

# Line, branch and cover-point coverage in every simulation build, and each
# run writes its own coverage.dat for make coverage (COVERAGE=0 turns it off)
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
VSIM_FLAGS += --coverage-line --coverage-user
VRUN_FLAGS += +verilator+coverage+file+coverage.dat
endif

# Every test fragment appends to TESTS and defines its build and run rules
# with the vtest macro: name, top module, source list, extra Verilator
# arguments, seed, run arguments. Tests with the same top, sources and
# arguments share one build.
TESTS :=
define vbuild
$(BUILD)/$(1)/V$(2): $(3) $(wildcard rtl/*.sv) | $(BUILD)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VSIM_FLAGS) --top-module $(2) -Mdir $(BUILD)/$(1) $(4) $(3) > $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
BUILT_$(1) := 1
endef

# Run rule shared by every test: name, build folder, simulation binary,
# wall-clock limit in seconds, seed, run arguments. A test passes when it
# exits 0, prints TEST PASSED and prints no error.
define vrun
$(BUILD)/$(1)/result: $(BUILD)/$(2)/$(3)
	@mkdir -p $(BUILD)/$(1)
	@cd $(BUILD)/$(1) && rm -f coverage.dat && timeout $(4) ../$(2)/$(3) $(VRUN_FLAGS) +verilator+seed+$(5) $(6) > run.log 2>&1; \
	  rc=$$$$?; if [ $$$$rc -eq 0 ] && grep -q "^TEST PASSED" run.log && ! grep -qE "%Error|%Fatal|ASSERT|FAILED" run.log; \
	  then echo pass > result; else echo "fail (exit $$$$rc)" > result; fi
	@echo "$(1): $$$$(cat $(BUILD)/$(1)/result)"
TESTS += $(1)
endef

define vtest
$(eval vkey := bin_$(2)_$(shell printf '%s' '$(3) $(4)' | md5sum | cut -c1-8))
$(if $(BUILT_$(vkey)),,$(eval $(call vbuild,$(vkey),$(2),$(3),$(4))))
$(eval $(call vrun,$(1),$(vkey),V$(2),900,$(5),$(6)))
endef

include $(sort $(wildcard dv/*/*.mk dv/unit/*/*.mk syn/*.mk))
include syn/pnr/pnr.mk

.PHONY: all lint test elab model clean $(addprefix test-,$(TESTS))
all: lint test elab

$(BUILD):
	@mkdir -p $(BUILD)

# LINT
lint: | $(BUILD)
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_FULL) --top-module imd_top
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_SMALL) --top-module imd_top
	$(SLANG) -q --top imd_top -f $(RTL_FULL)
	$(SLANG) -q --top imd_top -f $(RTL_SMALL)

# ELABORATION
elab: | $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab_small.log -c syn/elab.tcl -- $(RTL_SMALL) imd_top
	$(YOSYS) -q -l $(BUILD)/elab_full.log -c syn/elab.tcl -- $(RTL_FULL) imd_top

# TESTS
# Tests named in dv/known_failures.txt run and are reported, but do not fail
# the target. Every other test must pass.
# The full-size runs take longest, so they are started first.
SLOW_TESTS := $(filter top_full_smoke% top_throughput% top_isolation% top_latency%,$(TESTS))
test: $(addprefix $(BUILD)/,$(addsuffix /result,$(SLOW_TESTS) $(filter-out $(SLOW_TESTS),$(TESTS))))
	@fail=0; for t in $(TESTS); do r=$$(cat $(BUILD)/$$t/result); \
	  known=$$(grep -E "^$$t( |$$)" dv/known_failures.txt || true); \
	  if [ "$$r" = pass ]; then echo "PASS  $$t"; \
	  elif [ -n "$$known" ]; then echo "KNOWN $$t: $$r"; \
	  else echo "FAIL  $$t: $$r"; fail=1; fi; done; \
	  [ $$fail -eq 0 ] || { echo "make test: failures"; exit 1; }

$(foreach t,$(TESTS),$(eval test-$(t): $(BUILD)/$(t)/result))

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C dv/model/murphi

clean:
	rm -rf $(BUILD)
