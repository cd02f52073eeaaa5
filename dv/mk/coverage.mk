# Top-level coverage, kept out of make test
.PHONY: coverage
coverage:
	@JOBS=$(JOBS) bash dv/coverage/run_coverage.sh $(BUILD)/coverage
