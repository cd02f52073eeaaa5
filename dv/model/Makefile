# Murphi models of the LSU ordering protocol and of its element-wise accesses

RUMUR ?= rumur
CC ?= cc
MODEL_BUILD ?= ../../build/lsu/model
MODELS := lsu_order lsu_element
CHECKS_lsu_order := WAIT_SAME_BLOCK_READ WAIT_OLDER_STORE WAIT_OLDER_LOAD DRAIN_DISCARDED_READS
CHECKS_lsu_element := ORDERED_LOAD_WAIT ORDERED_STORE_WAIT FOF_HOLD FOF_STOP_AT_FAULT

.PHONY: run clean
.SECONDARY:

passes := $(foreach model,$(MODELS),$(MODEL_BUILD)/$(model).pass)
fails := $(foreach model,$(MODELS),$(foreach check,$(CHECKS_$(model)),$(MODEL_BUILD)/$(model).no_$(check).fail))

run: $(passes) $(fails)
	@echo "model: $(MODELS) passed, and each check found its counterexample when switched off"

$(MODEL_BUILD)/%.m: %.m
	@mkdir -p $(MODEL_BUILD)
	cp $< $@

# Switch one check off
define no_check
$(MODEL_BUILD)/$(1).no_$(2).m: $(1).m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  $(2): true;/  $(2): false;/' $$< > $$@
	grep -q '^  $(2): false;' $$@
endef
$(foreach model,$(MODELS),$(foreach check,$(CHECKS_$(model)),$(eval $(call no_check,$(model),$(check)))))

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
	@grep -A2 "error trace for the error" $(MODEL_BUILD)/$*.log | tail -1
	@grep -q "error trace for the error" $(MODEL_BUILD)/$*.log
	@touch $@

clean:
	rm -rf $(MODEL_BUILD)
