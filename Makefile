# Sparwood-VPU build and test

SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
TOP ?= spw_vpu
RTL_F := rtl/spw_vpu.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

VLT_WAIVERS := rtl/lint/verilator.vlt

# Flattened source list of the shipped build
rtl_sources = $(shell awk -f dv/scripts/flatten_f.awk $(RTL_F))

.PHONY: all lint elab test model synth pnr flow-finish clean
all: lint elab test

lint:
	@echo "lint: verilator -Wall on $(TOP)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(VLT_WAIVERS) -f $(RTL_F)
	@echo "lint: slang on $(TOP)"
	$(SLANG) --top $(TOP) -f $(RTL_F)

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang on $(TOP)"
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Unit and top-level tests register themselves through dv/mk/*.mk
TESTS :=
include $(wildcard dv/mk/*.mk)

test: $(TESTS)
	@echo "test: all test targets finished"

model:
	$(MAKE) -C dv/model run

# Synthesis and layout outside CI, through the OpenROAD flow scripts
SPW_ROOT := $(CURDIR)
FLOW_DESIGN ?= spw_vpu
flow_args = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SPW_ROOT)/syn/config.mk \
	SPW_ROOT=$(SPW_ROOT) DESIGN_NAME=$(FLOW_DESIGN) \
	WORK_HOME=$(SPW_ROOT)/$(BUILD)/flow/$(FLOW_DESIGN) NUM_CORES=$(JOBS)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(flow_args) synth
	$(MAKE) $(flow_args) floorplan

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(MAKE) FLOW_DESIGN=spw_lane flow-finish

flow-finish:
	$(MAKE) $(flow_args) finish

clean:
	rm -rf $(BUILD)

# Formal proofs at small sizes through SymbiYosys
FORMAL_JOBS := $(patsubst dv/formal/%.sby,formal-%,$(wildcard dv/formal/*.sby))
.PHONY: formal $(FORMAL_JOBS)
formal: $(FORMAL_JOBS)
	@echo "formal: every proof passed"

$(FORMAL_JOBS): formal-%:
	@echo "formal: proving $*"
	sby -f -d $(BUILD)/formal/$* dv/formal/$*.sby
