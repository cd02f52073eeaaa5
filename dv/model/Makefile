# Murphi models of the LSU ordering protocol

RUMUR ?= rumur
CC ?= cc
MODEL_BUILD ?= ../../build/lsu/model
MODEL := lsu_order
CHECKS := WAIT_SAME_BLOCK_READ WAIT_OLDER_STORE WAIT_OLDER_LOAD DRAIN_DISCARDED_READS

.PHONY: run clean
.SECONDARY:

run: $(MODEL_BUILD)/$(MODEL).pass $(foreach check,$(CHECKS),$(MODEL_BUILD)/no_$(check).fail)
	@echo "model: $(MODEL) passed, and each check found its counterexample when switched off"

$(MODEL_BUILD)/$(MODEL).m: $(MODEL).m
	@mkdir -p $(MODEL_BUILD)
	cp $< $@

# Switch one check off
$(MODEL_BUILD)/no_%.m: $(MODEL).m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(CC) -std=c11 -O2 -mcx16 -o $@ $< -lpthread

$(MODEL_BUILD)/%.pass: $(MODEL_BUILD)/%.bin
	@echo "model: checking $*"
	timeout 300 $< > $(MODEL_BUILD)/$*.log; status=$$?; tail -4 $(MODEL_BUILD)/$*.log; \
	  grep -q "No error found" $(MODEL_BUILD)/$*.log && [ $$status -eq 0 ]
	@touch $@

$(MODEL_BUILD)/%.fail: $(MODEL_BUILD)/%.bin
	@echo "model: checking $*, expecting a counterexample"
	timeout 300 $< > $(MODEL_BUILD)/$*.log || true
	@grep -A1 "error trace for the error" $(MODEL_BUILD)/$*.log | tail -1
	@grep -q "error trace for the error" $(MODEL_BUILD)/$*.log
	@touch $@

clean:
	rm -rf $(MODEL_BUILD)
