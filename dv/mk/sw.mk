# Software reference flow on Spike

TESTS += test-sw
.PHONY: test-sw
test-sw:
	@bash dv/sw/run_sw.sh $(BUILD)/sw
