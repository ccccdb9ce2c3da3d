# RTL MUTANTS
# A unit joins MUTANT_UNITS once its own tests pass. Its rows are planted in
# scratch copies of the tree and run against their tests, and the unmutated
# results in $(BUILD) must pass first. The rows compile with the coverage
# setting of those results, so that they share their compiled objects.
# MUTANT_WAIT=SECONDS starts every row as soon as its unmutated result is
# written by a make test that runs beside this one.
MUTANT_UNITS      := ingress segbuf flowctx sched lane rulemem report dma image cpl regs top
MUTANT_JOBS       ?= $(shell nproc)
MUTANT_BUILD_JOBS ?= 2
MUTANT_WAIT       ?=
MUTANT_ARGS       ?=
MUTANT_TESTS      := $(shell python3 dv/mutants/run.py --list-tests --units "$(MUTANT_UNITS)")

.PHONY: mutants
mutants: $(if $(MUTANT_WAIT),,$(addprefix $(BUILD)/,$(addsuffix /result,$(MUTANT_TESTS))))
	python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  --coverage $(COVERAGE) --baseline $(BUILD) $(if $(MUTANT_WAIT),--wait $(MUTANT_WAIT)) $(MUTANT_ARGS)
