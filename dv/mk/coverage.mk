# Top-level coverage, kept out of make test
.PHONY: coverage
coverage:
	@bash dv/coverage/run_coverage.sh $(BUILD)/coverage $(TB_TOP_BUILD)
