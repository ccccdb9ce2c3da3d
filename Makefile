# Imaichi-DPI build, lint, elaboration and tests
SHELL     := /bin/bash
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)

RTL_FULL  := rtl/imd.f
RTL_SMALL := rtl/imd_small.f

# Simulation builds: assertions on, random initial state. The code that
# runs once (constructors, initial blocks, coverage points) is compiled
# without optimization, which saves build time and no run time. Every split
# C++ file is compiled on its own (--output-groups 0), because Verilator
# otherwise joins them into one file per build job, which leaves the cores
# idle behind the largest and recompiles a whole group for one change.
# The test builds run the C++ build after Verilator has exited, so that its
# memory is free for the compilers.
VSIM_BASE := --main --exe --timing --assert \
  --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -CFLAGS -std=c++17 \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0
VSIM_MAKE := OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The code that runs often is compiled at -Og, which took 79% of the CPU
# time of -O1 for the reduced top-level build and ran top_interleave 5%
# slower. Unit benches are compiled at -O0, which takes about a third of
# the CPU time of -O1. Their runs take a few seconds and are about six times
# slower, which costs far less than it saves. A bench whose runs take ten
# seconds or more at -Og adds its top module to FAST_BENCHES and is compiled
# as the top-level builds are.
VSIM_MAKE_UNIT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
FAST_BENCHES   :=
VSIM_FLAGS = --binary -j $(JOBS) $(VSIM_BASE) -MAKEFLAGS "$(VSIM_MAKE)"
VRUN_FLAGS := +verilator+rand+reset+2

# Compiled objects are shared between builds through ccache when it is
# installed, so a build whose generated C++ differs from an earlier one in a
# few files (another configuration of a bench, a planted fault) compiles
# only those. Paths are hashed relative to the tree, so that copies of the
# tree share the cache that CCACHE_DIR names.
ifneq ($(shell command -v ccache),)
export OBJCACHE          ?= ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_NOHASHDIR  := 1
export CCACHE_MAXSIZE    ?= 30G
endif

# Line, branch and cover-point coverage in every simulation build, and each
# run writes its own coverage.dat for make coverage (COVERAGE=0 turns it off)
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
VSIM_BASE  += --coverage-line --coverage-user
VRUN_FLAGS += +verilator+coverage+file+coverage.dat
endif

# Every test fragment appends to TESTS and defines its build and run rules
# with the vtest macro: name, top module, source list, extra Verilator
# arguments, seed, run arguments. Tests with the same top, sources and
# arguments share one build. A fragment adds the long and repeated forms of
# its tests to LONG_TESTS, which make test-long runs and make test leaves out.
TESTS :=
LONG_TESTS :=
define vbuild
$(BUILD)/$(1)/V$(2): $(3) $(wildcard rtl/*.sv) | $(BUILD)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VSIM_BASE) --top-module $(2) -Mdir $(BUILD)/$(1) $(4) $(3) > $(BUILD)/$(1)/build.log 2>&1 \
	  && $(MAKE) -C $(BUILD)/$(1) -f V$(2).mk -j $(JOBS) $(if $(filter $(2),$(FAST_BENCHES)),$(VSIM_MAKE),$(VSIM_MAKE_UNIT)) \
	  >> $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
BUILT_$(1) := 1
endef

# Run rule shared by every test: name, build folder, simulation binary,
# time limit in seconds, seed, run arguments. A test passes when it exits 0,
# prints TEST PASSED and prints no error. RUN_LIMIT replaces every time
# limit, and each run writes its wall-clock time to seconds.
# The limit counts CPU seconds, so that a loaded or smaller machine does not
# end a run that is still working, and a wall-clock limit of four times as
# much ends a run that waits without using the CPU.
define vrun
$(BUILD)/$(1)/result: $(BUILD)/$(2)/$(3)
	@mkdir -p $(BUILD)/$(1)
	@cd $(BUILD)/$(1) && rm -f coverage.dat && limit=$(or $(RUN_LIMIT),$(4)) && begin=$$$$(date +%s%3N) && \
	  ( ulimit -t $$$$limit && exec timeout $$$$(( 4 * limit )) ../$(2)/$(3) $(VRUN_FLAGS) +verilator+seed+$(5) $(6) ) > run.log 2>&1; \
	  rc=$$$$?; ms=$$$$(( $$$$(date +%s%3N) - begin )); printf '%d.%03d\n' $$$$(( ms / 1000 )) $$$$(( ms % 1000 )) > seconds; if [ $$$$rc -eq 0 ] && grep -q "^TEST PASSED" run.log && ! grep -qE "%Error|%Fatal|ASSERT|FAILED" run.log; \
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

.PHONY: all lint test test-long elab model clean $(addprefix test-,$(TESTS))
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
# make test runs the CI set, every test outside LONG_TESTS. Tests named in
# dv/known_failures.txt run and are reported, but do not fail the target.
# Every other test must pass.
CI_TESTS := $(filter-out $(LONG_TESTS),$(TESTS))
ifneq ($(filter-out $(TESTS),$(LONG_TESTS)),)
$(error LONG_TESTS names tests that do not exist: $(filter-out $(TESTS),$(LONG_TESTS)))
endif

# The longest runs are started first, then the tests that the planted
# faults run against, so that make mutants can start its rows beside the
# rest. With -j, GNU make starts every build it can reach before it runs a
# test whose build is done, so the two top-level builds of the longest runs
# come first, behind a .WAIT.
SLOW_TESTS  := $(foreach t,top_latency top_head_wrap top_isolation_reads top_throughput top_full_smoke \
  top_long top_long_path rulemem_full lanesmoke_small lanesmoke_full,$(filter $(t),$(CI_TESTS)))
FIRST_TESTS := $(SLOW_TESTS) $(filter $(MUTANT_TESTS),$(CI_TESTS))
FIRST_BUILDS := $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_small/Vimd_tb_top

define judge
	@fail=0; for t in $(1); do r=$$(cat $(BUILD)/$$t/result); \
	  known=$$(grep -E "^$$t( |$$)" dv/known_failures.txt || true); \
	  if [ "$$r" = pass ]; then echo "PASS  $$t"; \
	  elif [ -n "$$known" ]; then echo "KNOWN $$t: $$r"; \
	  else echo "FAIL  $$t: $$r"; fail=1; fi; done; \
	  [ $$fail -eq 0 ] || { echo "make $(2): failures"; exit 1; }
endef

test: $(FIRST_BUILDS) .WAIT $(addprefix $(BUILD)/,$(addsuffix /result,$(FIRST_TESTS) $(filter-out $(FIRST_TESTS),$(CI_TESTS))))
	$(call judge,$(CI_TESTS),test)

# The long set runs outside CI, the longest first
LONG_FIRST := $(filter top_isolation%_long top_latency% top_throughput% top_isolation% matcher_throughput%,$(LONG_TESTS))
test-long: $(addprefix $(BUILD)/,$(addsuffix /result,$(LONG_FIRST) $(filter-out $(LONG_FIRST),$(LONG_TESTS))))
	$(call judge,$(LONG_TESTS),test-long)

$(foreach t,$(TESTS),$(eval test-$(t): $(BUILD)/$(t)/result))

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C dv/model/murphi

clean:
	rm -rf $(BUILD)
