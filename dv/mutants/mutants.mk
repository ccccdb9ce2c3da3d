# RTL MUTANTS
# A unit joins MUTANT_UNITS once its own tests pass. Its rows are planted in
# scratch copies of the tree and run against their tests, and the unmutated
# results in $(BUILD) must pass first. The rows compile with the coverage
# setting of those results, so that they share their compiled objects.
# MUTANT_BESIDE=PID runs beside the make test of that process id, which
# writes the unmutated results. Each row starts once its result has passed,
# and a result still missing when that make has ended is run here.
MUTANT_UNITS      := ingress segbuf flowctx sched lane rulemem report dma image cpl regs top
MUTANT_JOBS       ?= $(shell nproc)
MUTANT_BUILD_JOBS ?= 2
MUTANT_BESIDE     ?=
MUTANT_ARGS       ?=
MUTANT_TESTS      := $(shell python3 dv/mutants/run.py --list-tests --units "$(MUTANT_UNITS)")

# Python sets LC_CTYPE to C.UTF-8 for its children when the locale is C,
# and ccache hashes LC_CTYPE, so the rows would find none of the objects of
# make test. PYTHONCOERCECLOCALE=0 leaves the locale as make test had it.
.PHONY: mutants
mutants: $(if $(MUTANT_BESIDE),,$(addprefix $(BUILD)/,$(addsuffix /result,$(MUTANT_TESTS))))
	PYTHONCOERCECLOCALE=0 python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  --coverage $(COVERAGE) --baseline $(BUILD) $(if $(MUTANT_BESIDE),--beside $(MUTANT_BESIDE)) $(MUTANT_ARGS)
