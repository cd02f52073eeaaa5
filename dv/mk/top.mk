# Top-level testbench, one coverage build shared by test-top, test-sw and coverage
TB_TOP_BUILD := $(BUILD)/tb

TESTS += test-top
.PHONY: tb-top test-top
tb-top:
	@bash dv/tb/run_top.sh $(TB_TOP_BUILD) build

test-top: tb-top
	@bash dv/tb/run_top.sh $(TB_TOP_BUILD)
