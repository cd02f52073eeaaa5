LSU_BUILD := $(BUILD)/lsu
LSU_SOURCES := -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/lsu/lsu.f \
	dv/tb/spw_tb_pkg.sv dv/tb/spw_axi_mem_bfm.sv dv/tb/spw_tlb_bfm.sv dv/unit/lsu/spw_lsu_tb.sv
LSU_SOURCES += dv/sva/spw_axi_id_tracker_sva.sv

# Run one case with LSU_ARGS=+test=<name>, or a group with LSU_ARGS=+only=<group>
LSU_ARGS ?=

TESTS += test-lsu
.PHONY: test-lsu
test-lsu:
	@mkdir -p $(LSU_BUILD)
	@echo "test-lsu: building the load-store unit testbench"
	$(VERILATOR) --binary -j 2 --assert --timing --top-module spw_lsu_tb -Mdir $(LSU_BUILD)/obj \
		-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -Idv/unit/lsu \
		$(VLT_WAIVERS) dv/tb/tb.vlt dv/unit/lsu/lsu_tb.vlt $(LSU_SOURCES)
	@echo "test-lsu: running directed, random, element-wise and rate tests"
	$(LSU_BUILD)/obj/Vspw_lsu_tb +verilator+rand+reset+2 +verilator+seed+5 \
		$(if $(STOP_ON_FAIL),+stop_on_fail) $(LSU_ARGS)
