# Soak of the random and stress tests over fresh seeds, outside CI
SOAK_BUILD ?= $(BUILD)/soak
SOAK_BASE ?= 5000
SOAK_COUNT ?= 30
SOAK_STRESS_COUNT ?= 4
SOAK_JOBS ?= 3
SOAK_OPT ?= -O1

.PHONY: soak soak-build
soak-build:
	@SOAK_OPT=$(SOAK_OPT) SOAK_JOBS=$(SOAK_JOBS) bash dv/tb/soak.sh $(SOAK_BUILD) build

soak:
	@SOAK_BASE=$(SOAK_BASE) SOAK_COUNT=$(SOAK_COUNT) SOAK_STRESS_COUNT=$(SOAK_STRESS_COUNT) \
	  SOAK_JOBS=$(SOAK_JOBS) SOAK_OPT=$(SOAK_OPT) SOAK_TESTS="$(SOAK_TESTS)" \
	  nice -n 19 bash dv/tb/soak.sh $(SOAK_BUILD)
