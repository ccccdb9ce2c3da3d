# FORMAL PROOFS
# Every dv/formal/*.sby runs in its own folder under $(BUILD)/formal. A proof
# passes only when SymbiYosys ends with DONE (PASS). A failed, undecided,
# timed-out or broken run fails the target.
SBY ?= sby
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))
formal: $(addprefix $(BUILD)/formal/,$(addsuffix /result,$(FORMAL_PROOFS)))
	@fail=0; for p in $(FORMAL_PROOFS); do r=$$(cat $(BUILD)/formal/$$p/result); \
	  if [ "$$r" = pass ]; then echo "PASS  formal $$p"; \
	  else echo "FAIL  formal $$p: $$r"; fail=1; fi; done; \
	  [ $$fail -eq 0 ] || { echo "make formal: failures"; exit 1; }

$(BUILD)/formal/%/result: dv/formal/%.sby $(wildcard dv/formal/*.sv) $(wildcard rtl/*.sv) | $(BUILD)
	@rm -rf $(BUILD)/formal/$* && mkdir -p $(BUILD)/formal
	@start=$$(date +%s); \
	  TMPDIR=/tmp $(SBY) -f -d $(BUILD)/formal/$*/run $< > $(BUILD)/formal/$*.log 2>&1; \
	  rc=$$?; secs=$$(( $$(date +%s) - start )); \
	  mv $(BUILD)/formal/$*.log $(BUILD)/formal/$*/sby.log; \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(BUILD)/formal/$*/sby.log; \
	  then echo pass > $(BUILD)/formal/$*/result; \
	  else echo "$$(grep -o 'DONE ([A-Z]*' $(BUILD)/formal/$*/sby.log | tail -n 1 | cut -c7-) (exit $$rc)" \
	    > $(BUILD)/formal/$*/result; fi; \
	  echo "formal $*: $$(cat $(BUILD)/formal/$*/result) in $${secs} s"

$(foreach p,$(FORMAL_PROOFS),$(eval formal-$(p): $(BUILD)/formal/$(p)/result))

# SCHEDULER PROOFS
# The wildcard above runs them under make formal. This target runs them alone.
SCHED_PROOFS := sched_own sched_order sched_progress sched_bounded sched_rounds
.PHONY: formal-sched
formal-sched: $(addprefix formal-,$(SCHED_PROOFS))
