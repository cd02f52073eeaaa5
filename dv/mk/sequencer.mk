# Sequencer and scoreboard unit test

SEQ_BUILD = $(BUILD)/sequencer
SEQ_SOURCES = -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/sequencer/sequencer.f \
	dv/unit/sequencer/seq_tb_pkg.sv dv/unit/sequencer/tb_spw_sequencer.sv
SEQ_SOURCES += dv/formal/spw_scoreboard_window.sv dv/sva/spw_scoreboard_sva.sv

TESTS += test-sequencer
.PHONY: test-sequencer
test-sequencer:
	@mkdir -p $(SEQ_BUILD)
	@echo "test-sequencer: building the sequencer testbench"
	$(VERILATOR) --binary -j 0 --assert --timescale 1ns/1ps --top-module tb_spw_sequencer \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		-Mdir $(SEQ_BUILD)/obj $(VLT_WAIVERS) $(SEQ_SOURCES)
	@echo "test-sequencer: running directed and random tests"
	@set -o pipefail; $(SEQ_BUILD)/obj/Vtb_spw_sequencer +verilator+rand+reset+2 \
		+verilator+seed+7 $(if $(STOP_ON_FAIL),+stop_on_fail) | tee $(SEQ_BUILD)/run.log
	@grep -q '^[1-9][0-9]* passed, 0 failed$$' $(SEQ_BUILD)/run.log
