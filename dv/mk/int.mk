INT_BUILD := $(BUILD)/int
INT_SOURCES := -f rtl/pkg/pkg.f rtl/lane/spw_int_pkg.sv rtl/lane/spw_int_seg_adder.sv rtl/lane/spw_int_csa_level.sv \
	rtl/lane/spw_int_mul.sv rtl/lane/spw_int_clmul.sv rtl/lane/spw_int_div.sv rtl/lane/spw_int_fixp.sv \
	rtl/lane/spw_int_unit.sv dv/unit/int/tb_spw_int_unit.sv

# Files are compiled without optimization, which builds the wide datapath loops fast
INT_VFLAGS := --binary -j 2 --assert --timing --timescale 1ns/1ps \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-int
.PHONY: test-int
test-int:
	@mkdir -p $(INT_BUILD)
	@echo "test-int: generating vectors from Python integers"
	python3 dv/unit/int/gen_int_vectors.py --count 60 --seed 5 --out $(INT_BUILD)/vectors.txt
	@echo "test-int: building the integer unit testbench, log in $(INT_BUILD)/build.log"
	@$(VERILATOR) $(INT_VFLAGS) --top-module tb_spw_int_unit -Mdir $(INT_BUILD)/obj \
		$(VLT_WAIVERS) $(INT_SOURCES) > $(INT_BUILD)/build.log 2>&1 \
		|| { tail -20 $(INT_BUILD)/build.log; exit 1; }
	@echo "test-int: running"
	$(INT_BUILD)/obj/Vtb_spw_int_unit +verilator+rand+reset+2 +verilator+seed+13 \
		+vectors=$(INT_BUILD)/vectors.txt $(if $(STOP_ON_FAIL),+stop_on_fail)
