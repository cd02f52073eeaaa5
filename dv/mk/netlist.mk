# Gate-level simulation of the synthesis netlists, outside CI

NETLIST_BUILD := $(BUILD)/netlist
NETLIST_UNITS := fp_add fma fdiv fcvt int
NETLIST_RESET_UNITS := fp_add fma fdiv fcvt int dispatch trap_ctrl reduce sequencer lsu
NETLIST_SEED ?= 7
KNOWN_FAILURES := dv/tests/cases/known_failures.txt
CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(sort $(wildcard $(CELL_DIR)/*RVT*.v)) $(CELL_DIR)/empty.v
VERILATOR_CELL_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(CELL_MODELS)) dv/netlist/asap7_flops.v

netlist_design = spw_$(1)$(if $(filter fp_add fma fdiv fcvt int reduce,$(1)),_unit)
netlist_file = $(BUILD)/flow/$(call netlist_design,$(1))/results/asap7/$(call netlist_design,$(1))/base/1_2_yosys.v

# The cell models draw many style and timing warnings, which stay in the build log
NETLIST_JOBS ?= 2
NETLIST_VFLAGS = --binary -j $(NETLIST_JOBS) --timing --timescale 1ns/1ps --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
NETLIST_RUN_ARGS = +verilator+rand+reset+2 +verilator+seed+$(NETLIST_SEED) $(if $(STOP_ON_FAIL),+stop_on_fail)

# Unit testbenches and their packages
netlist_tb_fp_add := -f rtl/pkg/pkg.f dv/unit/fp_add/tb_fp_add.sv
netlist_tb_fma := -f rtl/pkg/pkg.f dv/unit/fma/tb_fma_unit.sv
netlist_tb_fdiv := -f rtl/pkg/pkg.f dv/unit/fdiv/tb_fdiv_unit.sv
netlist_tb_fcvt := -f rtl/pkg/pkg.f dv/unit/fcvt/tb_fcvt_unit.sv
netlist_tb_int := -f rtl/pkg/pkg.f rtl/lane/spw_int_pkg.sv dv/netlist/spw_int_unit_netlist.sv \
	dv/unit/int/tb_spw_int_unit.sv
netlist_top_fp_add := tb_fp_add
netlist_top_fma := tb_fma_unit
netlist_top_fdiv := tb_fdiv_unit
netlist_top_fcvt := tb_fcvt_unit
netlist_top_int := tb_spw_int_unit

.PHONY: netlist-prove-sequencer netlist-test netlist-reset netlist-synth $(addprefix netlist-test-,$(NETLIST_UNITS)) \
	$(addprefix netlist-reset-,$(NETLIST_RESET_UNITS)) $(addprefix netlist-synth-,$(NETLIST_RESET_UNITS))

netlist-test: $(addprefix netlist-test-,$(NETLIST_UNITS))
	@echo "netlist-test: every unit passed on its netlist"

netlist-reset: $(addprefix netlist-reset-,$(NETLIST_RESET_UNITS))
	@echo "netlist-reset: every unit passed or is a listed known failure"

# Synthesize a unit through the flow's synthesis step, which does nothing when it is up to date
$(addprefix netlist-synth-,$(NETLIST_RESET_UNITS)): netlist-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "netlist: FLOW_HOME is not set"; exit 1; }
	@echo "netlist: synthesizing $(call netlist_design,$*)"
	$(MAKE) --no-print-directory netlist-synth FLOW_DESIGN=$(call netlist_design,$*)

netlist-synth:
	@test "$(FLOW_DESIGN)" != spw_vpu || { echo "netlist-synth: use netlist-synth-<unit>"; exit 1; }
	$(MAKE) $(flow_args) synth

# Build a unit testbench on the netlist, renaming the integer unit for its wrapper
define netlist_build
	@mkdir -p $(NETLIST_BUILD)/$(1)
	@echo "netlist-test-$(1): building the testbench on $(call netlist_file,$(1)), log in $(NETLIST_BUILD)/$(1)/build.log"
	@sed 's/^module spw_int_unit(/module spw_int_unit_gates(/' $(call netlist_file,$(1)) > $(NETLIST_BUILD)/$(1)/netlist.v
	@$(VERILATOR) $(NETLIST_VFLAGS) --top-module $(netlist_top_$(1)) -Mdir $(NETLIST_BUILD)/$(1)/obj -o sim \
	  $(netlist_tb_$(1)) $(NETLIST_BUILD)/$(1)/netlist.v $(VERILATOR_CELL_MODELS) > $(NETLIST_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -20 $(NETLIST_BUILD)/$(1)/build.log; exit 1; }
endef

# Run and fail on anything but a pass line with no failures
define netlist_run
	@echo "netlist-test-$(1): running, log in $(NETLIST_BUILD)/$(1)/run.log"
	@set -o pipefail; $(NETLIST_BUILD)/$(1)/obj/sim $(NETLIST_RUN_ARGS) $(2) 2>&1 | tee $(NETLIST_BUILD)/$(1)/run.log \
	  | grep -E 'passed|FAIL|Error|error' | tail -40
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(NETLIST_BUILD)/$(1)/run.log \
	  || { echo "netlist-test-$(1): FAILED"; exit 1; }
	@echo "netlist-test-$(1): passed"
endef

# Every file of make test-fp_add, cut to its first 100 vectors
netlist-test-fp_add: netlist-synth-fp_add
	@rm -rf $(NETLIST_BUILD)/fp_add/vectors && mkdir -p $(NETLIST_BUILD)/fp_add/vectors
	@echo "netlist-test-fp_add: generating vectors"
	@seed=1; \
	( for fmt in f16 f32 f64; do for op in $(FP_ADD_OPS); do \
	    echo "--op $$op --fmt $$fmt --count 100 --seed $$seed --out $(NETLIST_BUILD)/fp_add/vectors/$${op}_$${fmt}.vec"; \
	    seed=$$((seed + 1)); \
	  done; done; \
	  for fmt in f16 f32; do for op in add sub; do \
	    echo "--op $$op --fmt $$fmt --wide --count 100 --seed $$seed --out $(NETLIST_BUILD)/fp_add/vectors/$${op}_$${fmt}_w.vec"; \
	    echo "--op $$op --fmt $$fmt --wide --wide-a --count 100 --seed $$((seed + 50)) --out $(NETLIST_BUILD)/fp_add/vectors/$${op}_$${fmt}_wa.vec"; \
	    seed=$$((seed + 1)); \
	  done; done ) | xargs -P 2 -L 1 python3 dv/tests/gen_fp_vectors.py > $(NETLIST_BUILD)/fp_add/generate.log
	$(call netlist_build,fp_add)
	$(call netlist_run,fp_add,+vecdir=$(NETLIST_BUILD)/fp_add/vectors)

# The random sets of make test-fma cut to 500 vectors each, and every directed set
netlist-test-fma: netlist-synth-fma
	@rm -rf $(NETLIST_BUILD)/fma/vectors && mkdir -p $(NETLIST_BUILD)/fma/vectors
	@echo "netlist-test-fma: generating vectors"
	@set -e; manifest=$(NETLIST_BUILD)/fma/vectors/manifest.txt; \
	for set in $(FMA_RANDOM_SETS); do \
	  set -- $$set; file=$(NETLIST_BUILD)/fma/vectors/random_$$1_$$2_$$3.txt; \
	  python3 dv/tests/gen_fp_vectors.py --op $$1 --fmt $$2 $$([ $$3 = 1 ] && echo --wide) \
	    --count 500 --seed $$5 --out $$file >> $(NETLIST_BUILD)/fma/generate.log; \
	  echo "$$1 $$2 $$3 $$file" >> $$manifest; \
	done; \
	for set in $(FMA_DIRECTED_SETS); do \
	  set -- $$set; file=$(NETLIST_BUILD)/fma/vectors/directed_$$1_$$2_$$3.txt; \
	  python3 dv/unit/fma/fma_directed.py --op $$1 --fmt $$2 $$([ $$3 = 1 ] && echo --wide) \
	    --out $$file >> $(NETLIST_BUILD)/fma/generate.log; \
	  echo "$$1 $$2 $$3 $$file" >> $$manifest; \
	done
	$(call netlist_build,fma)
	$(call netlist_run,fma,+manifest=$(NETLIST_BUILD)/fma/vectors/manifest.txt +seed=$(FMA_SEED))

# 60 micro-ops per operation and format, enough to reach the reset of the testbench at micro-op 500
netlist-test-fdiv: netlist-synth-fdiv
	@mkdir -p $(NETLIST_BUILD)/fdiv
	@echo "netlist-test-fdiv: generating vectors"
	python3 dv/unit/fdiv/gen_fdiv_vectors.py --count 60 --seed $(FDIV_SEED) --out $(NETLIST_BUILD)/fdiv/vectors.txt \
	  > $(NETLIST_BUILD)/fdiv/generate.log
	$(call netlist_build,fdiv)
	$(call netlist_run,fdiv,+vectors=$(NETLIST_BUILD)/fdiv/vectors.txt)

# Every kind of make test-fcvt, cut to its first 100 vectors, without the exhaustive FP16 estimates
netlist-test-fcvt: netlist-synth-fcvt
	@rm -rf $(NETLIST_BUILD)/fcvt/vectors && mkdir -p $(NETLIST_BUILD)/fcvt/vectors
	@echo "netlist-test-fcvt: generating vectors"
	@seed=100; \
	( for kind in $$(python3 $(FCVT_GEN) --list); do \
	    echo "--kind $$kind --count 100 --seed $$seed --out $(NETLIST_BUILD)/fcvt/vectors/$$kind.vec"; \
	    seed=$$((seed + 1)); \
	  done ) | xargs -P 2 -L 1 python3 $(FCVT_GEN) > $(NETLIST_BUILD)/fcvt/generate.log
	@for kind in $$(python3 $(FCVT_GEN) --list); do echo "$$kind $$kind.vec"; done \
	  > $(NETLIST_BUILD)/fcvt/vectors/index.txt
	$(call netlist_build,fcvt)
	$(call netlist_run,fcvt,+vecdir=$(NETLIST_BUILD)/fcvt/vectors)

# Four words per op, element width and vxrm, with the seed of make test-int
netlist-test-int: netlist-synth-int
	@mkdir -p $(NETLIST_BUILD)/int
	@echo "netlist-test-int: generating vectors"
	python3 dv/unit/int/gen_int_vectors.py --count 4 --seed 5 --out $(NETLIST_BUILD)/int/vectors.txt \
	  > $(NETLIST_BUILD)/int/generate.log
	$(call netlist_build,int)
	$(call netlist_run,int,+vectors=$(NETLIST_BUILD)/int/vectors.txt)

# Packed encodings of the package types, printed by Verilator because Icarus cannot read the packages
$(NETLIST_BUILD)/reset/encodings.svh: dv/netlist/reset_encodings.sv $(shell awk -f dv/scripts/flatten_f.awk rtl/pkg/pkg.f)
	@mkdir -p $(NETLIST_BUILD)/reset
	@echo "netlist-reset: printing the package encodings into $@"
	@$(VERILATOR) --binary -j $(NETLIST_JOBS) --top-module reset_encodings -Mdir $(NETLIST_BUILD)/reset/encodings \
	  $(shell awk -f dv/scripts/flatten_f.awk rtl/pkg/pkg.f) $< > $(NETLIST_BUILD)/reset/encodings.build.log 2>&1 \
	  || { tail -20 $(NETLIST_BUILD)/reset/encodings.build.log; exit 1; }
	@$(NETLIST_BUILD)/reset/encodings/Vreset_encodings | grep '^`define' > $@.next
	@grep -q LSU_REPORT_MASK $@.next || { echo "netlist-reset: the encodings are incomplete"; exit 1; }
	@mv $@.next $@

# Icarus on the netlist from X: every flop starts at X, as the cell models leave it
$(addprefix netlist-reset-,$(NETLIST_RESET_UNITS)): netlist-reset-%: netlist-synth-% $(NETLIST_BUILD)/reset/encodings.svh
	@mkdir -p $(NETLIST_BUILD)/reset
	@python3 dv/netlist/reset_flops.py --netlist $(call netlist_file,$*) --top $(call netlist_design,$*) \
	  --out $(NETLIST_BUILD)/reset/$*_flops.svh
	@echo "netlist-reset-$*: compiling dv/netlist/reset_$*.sv on $(call netlist_file,$*)"
	@/usr/bin/time -f "netlist-reset-$*: compile took %e s and %M KB" \
	  iverilog -g2012 -o $(NETLIST_BUILD)/reset/$*.vvp -I dv/netlist -I $(NETLIST_BUILD)/reset dv/netlist/reset_$*.sv \
	  $(call netlist_file,$*) $(CELL_MODELS) > $(NETLIST_BUILD)/reset/$*.build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(NETLIST_BUILD)/reset/$*.build.log | tail -20; exit 1; }
	@grep 'compile took' $(NETLIST_BUILD)/reset/$*.build.log
	@set -o pipefail; /usr/bin/time -f "netlist-reset-$*: run took %e s and %M KB" vvp -n $(NETLIST_BUILD)/reset/$*.vvp | tee $(NETLIST_BUILD)/reset/$*.log | grep -v '^VCD'
	@grep -q '^reset_$*: PASSED$$' $(NETLIST_BUILD)/reset/$*.log || { \
	  reason=$$(awk '$$1 == "netlist-reset-$*" { $$1 = ""; sub(/^ /, ""); print; exit }' $(KNOWN_FAILURES)); \
	  if [ -n "$$reason" ]; then echo "netlist-reset-$*: KNOWN FAILURE: $$reason"; \
	  else echo "netlist-reset-$*: FAILED"; exit 1; fi; }

# Top-level tests with netlists of the central units in place of their RTL
NETLIST_TOP_UNITS ?= dispatch trap_ctrl sequencer
NETLIST_TOP_TESTS ?= smoke vsetvl_forms scalar_moves mem_traps axi_errors drain perf_chain perf_fmacc_vv \
	perf_strided_load
netlist_top_env = NETLIST_CELL_MODELS="$(VERILATOR_CELL_MODELS)" NETLIST_JOBS=$(NETLIST_JOBS) \
	NETLIST_FLOW=$(BUILD)/flow

.PHONY: netlist-top netlist-top-fault
netlist-top: $(addprefix netlist-synth-,$(NETLIST_TOP_UNITS))
	@$(netlist_top_env) NETLIST_TOP_UNITS="$(foreach unit,$(NETLIST_TOP_UNITS),$(call netlist_design,$(unit)))" \
	  NETLIST_TOP_TESTS="$(NETLIST_TOP_TESTS)" bash dv/netlist/netlist_top.sh $(NETLIST_BUILD)/top

# Deliberate test bug in a copy of the dispatch netlist: bit 0 of the tag of every report stuck at
# 0 (report_o[147]). The target passes only when the test fails, with the shadow compare and without.
NETLIST_FAULT_TEST ?= smoke
NETLIST_FAULT_PIN ?= report_o[147]
netlist-top-fault: netlist-synth-dispatch
	@mkdir -p $(NETLIST_BUILD)/fault
	@echo "netlist-top-fault: $(NETLIST_FAULT_PIN) of spw_dispatch stuck at 0 in $(NETLIST_BUILD)/fault/spw_dispatch.v"
	@python3 dv/netlist/stuck_at.py --netlist $(call netlist_file,dispatch) --pin '$(NETLIST_FAULT_PIN)' \
	  --out $(NETLIST_BUILD)/fault/spw_dispatch.v
	@$(netlist_top_env) NETLIST_TOP_UNITS=spw_dispatch NETLIST_FILE_dispatch=$(NETLIST_BUILD)/fault/spw_dispatch.v \
	  bash dv/netlist/netlist_top.sh $(NETLIST_BUILD)/fault build
	@echo "netlist-top-fault: $(NETLIST_FAULT_TEST) with the shadow compare"
	@rm -f $(NETLIST_BUILD)/fault/logs/*.log
	@! $(netlist_top_env) NETLIST_TOP_UNITS=spw_dispatch NETLIST_TOP_TESTS=$(NETLIST_FAULT_TEST) \
	  bash dv/netlist/netlist_top.sh $(NETLIST_BUILD)/fault run-only \
	  || { echo "netlist-top-fault: the fault was not found"; exit 1; }
	@grep -q 'the RTL shadow has' $(NETLIST_BUILD)/fault/logs/*.log \
	  || { echo "netlist-top-fault: the test failed, but not at the compare"; exit 1; }
	@echo "netlist-top-fault: $(NETLIST_FAULT_TEST) without the shadow compare"
	@rm -f $(NETLIST_BUILD)/fault/logs/*.log
	@! $(netlist_top_env) NETLIST_TOP_UNITS=spw_dispatch NETLIST_TOP_TESTS=$(NETLIST_FAULT_TEST) \
	  NETLIST_TOP_ARGS=+netlist_compare_off bash dv/netlist/netlist_top.sh $(NETLIST_BUILD)/fault run-only \
	  || { echo "netlist-top-fault: the testbench alone did not find the fault"; exit 1; }
	@grep -q 'Assertion failed' $(NETLIST_BUILD)/fault/logs/*.log \
	  || { echo "netlist-top-fault: the test failed, but no check of the testbench fired"; exit 1; }
	@echo "netlist-top-fault: the fault failed $(NETLIST_FAULT_TEST) both ways"

# Yosys proof that the sequencer's complete_valid_o is 0 in the first cycle after reset with idle
# inputs, whatever the flops without reset and insn_i hold
LIBERTY_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SEQUENCER_IDLE := insn_valid_i=0 permit_i=0 discard_i=0 lane_report_i=0 ldw_count_i=0 ldw_ready_i=1 \
	lsu_rd_ready_i=1 store_done_valid_i=0 store_done_iid_i=0 xln_ready_i=1 xln_done_valid_i=0 xln_done_iid_i=0 \
	xln_done_words_i=0 xln_done_fflags_i=0 rst_ni=1
netlist-prove-sequencer: netlist-synth-sequencer
	@mkdir -p $(NETLIST_BUILD)/prove
	@python3 dv/netlist/reset_prove.py --netlist $(call netlist_file,sequencer) --top spw_sequencer \
	  --output complete_valid_o --value 0 --idle $(SEQUENCER_IDLE) \
	  --liberty $(wildcard $(LIBERTY_DIR)/asap7sc7p5t_*_RVT_SS_nldm_*.lib.gz) \
	  --sequential $(LIBERTY_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib --out $(NETLIST_BUILD)/prove/sequencer.ys
	@echo "netlist-prove-sequencer: running Yosys sat, log in $(NETLIST_BUILD)/prove/sequencer.log"
	@$(YOSYS) -q -l $(NETLIST_BUILD)/prove/sequencer.log -s $(NETLIST_BUILD)/prove/sequencer.ys > /dev/null 2>&1 \
	  || { tail -5 $(NETLIST_BUILD)/prove/sequencer.log; echo "netlist-prove-sequencer: FAILED"; exit 1; }
	@grep -q 'SAT proof finished - no model found: SUCCESS' $(NETLIST_BUILD)/prove/sequencer.log \
	  || { echo "netlist-prove-sequencer: FAILED, no proof"; exit 1; }
	@echo "netlist-prove-sequencer: proved"
