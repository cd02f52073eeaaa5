LANE_BUILD := $(BUILD)/lane
LANE_SOURCES := -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/fpu/fpu.f -f rtl/lane/lane.f \
	dv/unit/lane/spw_lane_tb_pkg.sv dv/unit/lane/tb_spw_lane.sv

# Loops stay rolled above four iterations, which halves the C++ the four lanes produce,
# and files are compiled one by one and without optimization so the large FP units build fast
LANE_VFLAGS := --binary -j 0 --output-groups 0 --assert --timescale 1ns/1ps --unroll-count 4 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-lane
.PHONY: test-lane
test-lane:
	@mkdir -p $(LANE_BUILD)
	@echo "test-lane: building the lane testbench, log in $(LANE_BUILD)/build.log"
	@$(VERILATOR) $(LANE_VFLAGS) --top-module tb_spw_lane -Mdir $(LANE_BUILD)/obj \
		$(VLT_WAIVERS) $(LANE_SOURCES) > $(LANE_BUILD)/build.log 2>&1 \
		|| { tail -20 $(LANE_BUILD)/build.log; exit 1; }
	@echo "test-lane: running four lanes on a fixed seed"
	$(LANE_BUILD)/obj/Vtb_spw_lane +verilator+rand+reset+2 +verilator+seed+11 \
		$(if $(STOP_ON_FAIL),+stop_on_fail)
