PERMUTE_BUILD := $(BUILD)/permute
PERMUTE_SOURCES := -f dv/ref/ref.f -f rtl/common/common.f -f rtl/fpu/fp_add.f -f rtl/permute/permute.f \
	dv/unit/permute/tb_spw_permute.sv
PERMUTE_VFLAGS := --binary -j 2 --assert --timing --timescale 1ns/1ps -Wno-WIDTH \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
PERMUTE_COUNT ?= 3000

TESTS += test-permute
.PHONY: test-permute
test-permute:
	@mkdir -p $(PERMUTE_BUILD)
	@echo "test-permute: building the permute testbench, log in $(PERMUTE_BUILD)/build.log"
	@$(VERILATOR) $(PERMUTE_VFLAGS) --top-module tb_spw_permute -Mdir $(PERMUTE_BUILD)/obj \
		$(VLT_WAIVERS) $(PERMUTE_SOURCES) > $(PERMUTE_BUILD)/build.log 2>&1 \
		|| { tail -30 $(PERMUTE_BUILD)/build.log; exit 1; }
	@echo "test-permute: running $(PERMUTE_COUNT) random cases on a fixed seed"
	$(PERMUTE_BUILD)/obj/Vtb_spw_permute +verilator+rand+reset+2 +verilator+seed+5 \
		+count=$(PERMUTE_COUNT) $(if $(STOP_ON_FAIL),+stop_on_fail)
