# Software reference flow on Spike, replayed on the shared tb_top build

TESTS += test-sw
.PHONY: test-sw
test-sw: tb-top
	@TB_TOP=$(TB_TOP_BUILD)/obj/Vtb_top bash dv/sw/run_sw.sh $(BUILD)/sw
