# RTL MUTANTS
# A unit joins MUTANT_UNITS once its own tests pass. Its rows are planted in
# scratch copies of the tree and run against their tests, and the unmutated
# results in $(BUILD) must pass first.
MUTANT_UNITS := ingress segbuf flowctx sched lane rulemem report dma image cpl regs top
MUTANT_JOBS  ?= 4
MUTANT_ARGS  ?=
MUTANT_TESTS := $(shell python3 dv/mutants/run.py --list-tests --units "$(MUTANT_UNITS)")

.PHONY: mutants
mutants: $(addprefix $(BUILD)/,$(addsuffix /result,$(MUTANT_TESTS)))
	python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) --baseline $(BUILD) $(MUTANT_ARGS)
