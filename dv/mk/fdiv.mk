# Divide and square root unit test with softfloatpy vectors

FDIV_BUILD := $(BUILD)/fdiv
FDIV_COUNT ?= 4000
FDIV_SEED ?= 41

TESTS += test-fdiv
.PHONY: test-fdiv
test-fdiv:
	@mkdir -p $(FDIV_BUILD)
	@echo "test-fdiv: generating vectors in $(FDIV_BUILD)"
	python3 dv/unit/fdiv/gen_fdiv_vectors.py --count $(FDIV_COUNT) --seed $(FDIV_SEED) \
	  --out $(FDIV_BUILD)/vectors.txt
	@echo "test-fdiv: building the testbench, log in $(FDIV_BUILD)/build.log"
	@$(VERILATOR) --binary -j 2 --assert --timing --top-module tb_fdiv_unit -Mdir $(FDIV_BUILD)/obj \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(VLT_WAIVERS) -f rtl/pkg/pkg.f -f rtl/fpu/fdiv.f dv/unit/fdiv/tb_fdiv_unit.sv \
	  > $(FDIV_BUILD)/build.log 2>&1 || { tail -20 $(FDIV_BUILD)/build.log; exit 1; }
	@echo "test-fdiv: running"
	@set -o pipefail; $(FDIV_BUILD)/obj/Vtb_fdiv_unit +vectors=$(FDIV_BUILD)/vectors.txt \
	  +verilator+rand+reset+2 +verilator+seed+$(FDIV_SEED) +verilator+quiet \
	  $(if $(STOP_ON_FAIL),+stop_on_fail) | grep -v 'Verilog \$$finish$$' | tee $(FDIV_BUILD)/run.log
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(FDIV_BUILD)/run.log
