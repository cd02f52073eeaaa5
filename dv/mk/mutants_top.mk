# Mutants judged by the top-level tests, outside CI
MUTANT_TOP_JOBS ?= 2
MUTANT_TOP_ROW_JOBS ?= 1
MUTANT_TOP_BUILD_JOBS ?= 2
MUTANT_TOP_IDS ?=
MUTANT_TOP_ARGS ?=
.PHONY: mutants-top
mutants-top:
	nice -n 19 python3 dv/mutants/run_top.py --work $(BUILD)/mutants-top --jobs $(MUTANT_TOP_JOBS) \
	  --row-jobs $(MUTANT_TOP_ROW_JOBS) --build-jobs $(MUTANT_TOP_BUILD_JOBS) \
	  $(if $(MUTANT_TOP_IDS),--ids $(MUTANT_TOP_IDS)) $(MUTANT_TOP_ARGS)
