# Murphi runs of the chain protocol. Generated C and logs go under OUT.
RUMUR   ?= rumur
CC      ?= gcc
OUT     ?= ../../../build/model
THREADS ?= 2

# Configurations of chain.m, as sed edits of its constants
# Failed pieces are left to the two-record runs to keep this one near two minutes.
CFG_chain    := -e 's/MIGRATE: true/MIGRATE: false/' -e 's/ACTIVATE: true/ACTIVATE: false/' -e 's/SWEEP: true/SWEEP: false/' \
  -e 's/FAILS:   true/FAILS:   false/'
CFG_gen      := -e 's/NREC:    3/NREC:    2/' -e 's/MIGRATE: true/MIGRATE: false/' -e 's/ACTIVATE: true/ACTIVATE: false/'
CFG_slots    := -e 's/NREC:    3/NREC:    2/' -e 's/RESETS: true/RESETS: false/' -e 's/SWEEP: true/SWEEP: false/'
# The generation window switched off must bring a stale flow back to life.
CFG_nowindow := $(CFG_gen) -e 's/GEN_WINDOW: true/GEN_WINDOW: false/'

# Runs of frame.m, the store's read-modify-write frame cycle by cycle. In
# frame the store counts each record on its slot itself. In late the count
# travels through the completion unit, behind the closing unpin, and a
# draining slot is freed under the segment's pieces.
CFG_frame := -e 's/NREC:     3/NREC:     2/' -e 's/SEG_LATE: true/SEG_LATE: false/'
CFG_late  := -e 's/NREC:     3/NREC:     2/'

PASS_RUNS := chain gen slots frame
FAIL_RUNS := nowindow late

.PHONY: all $(PASS_RUNS) $(FAIL_RUNS)
all: $(PASS_RUNS) $(FAIL_RUNS)

SRC_frame := frame.m
SRC_late  := frame.m

.SECONDEXPANSION:
$(OUT)/%.m: $$(or $$(SRC_$$*),chain.m) Makefile
	@mkdir -p $(OUT)
	sed $(CFG_$*) $< > $@

$(OUT)/%: $(OUT)/%.m
	$(RUMUR) --threads $(THREADS) --output $@.c $<
	$(CC) -O2 -mcx16 -o $@ $@.c -lpthread

$(PASS_RUNS): %: $(OUT)/%
	@timeout 300 $(OUT)/$* > $(OUT)/$*.log 2>&1; rc=$$?; \
	  grep -E "states, .* rules fired" $(OUT)/$*.log | tail -n 1; \
	  if [ $$rc -eq 0 ] && grep -q "No error found" $(OUT)/$*.log; then echo "$*: pass"; \
	  else echo "$*: FAIL (exit $$rc, see $(OUT)/$*.log)"; exit 1; fi

$(FAIL_RUNS): %: $(OUT)/%
	@timeout 300 $(OUT)/$* > $(OUT)/$*.log 2>&1; \
	  grep -E "^\s+(invariant|assertion)" $(OUT)/$*.log | head -n 1; \
	  if grep -q "error(s) found" $(OUT)/$*.log; then echo "$*: counterexample found as expected"; \
	  else echo "$*: FAIL (no counterexample)"; exit 1; fi
