DISPATCH_BUILD := $(BUILD)/dispatch
DISPATCH_REF := $(wildcard dv/ref/spw_ref_pkg.sv)
DISPATCH_SOURCES := -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/dispatch/dispatch.f \
	$(if $(DISPATCH_REF),$(filter-out rtl/pkg/%,$(shell awk -f dv/scripts/flatten_f.awk dv/ref/ref.f)) +define+SPW_HAVE_REF) \
	dv/unit/dispatch/spw_dispatch_tb_pkg.sv dv/unit/dispatch/tb_spw_dispatch.sv

TESTS += test-dispatch
.PHONY: test-dispatch
test-dispatch:
	@mkdir -p $(DISPATCH_BUILD)
	@echo "test-dispatch: building the dispatch testbench"
	$(VERILATOR) --binary -j 3 --assert --timescale 1ns/1ps --top-module tb_spw_dispatch \
		-Mdir $(DISPATCH_BUILD)/obj -Idv/unit/dispatch $(VLT_WAIVERS) dv/unit/dispatch/tb_dispatch.vlt \
		$(DISPATCH_SOURCES)
	@echo "test-dispatch: running directed tests and the encoding sweep"
	$(DISPATCH_BUILD)/obj/Vtb_spw_dispatch +verilator+rand+reset+2 +verilator+seed+7 \
		$(if $(STOP_ON_FAIL),+stop_on_fail)
