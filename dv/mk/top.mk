TESTS += test-top
.PHONY: test-top
test-top:
	@bash dv/tb/run_top.sh $(BUILD)/tb
