# Crypto unit: lint and the unit test against the reference package

CRYPTO_UNIT_BUILD := $(BUILD)/crypto_unit
CRYPTO_UNIT_RTL := -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/crypto/crypto_unit.f
CRYPTO_UNIT_REF := dv/ref/spw_ref_crypto_pkg.sv
CRYPTO_UNIT_COUNT ?= 600
CRYPTO_UNIT_SEED ?= 23

TESTS += test-crypto_unit
.PHONY: test-crypto_unit
test-crypto_unit:
	@mkdir -p $(CRYPTO_UNIT_BUILD)
	@echo "test-crypto_unit: verilator -Wall and slang on spw_crypto_unit"
	@$(VERILATOR) --lint-only --quiet -Wall --top-module spw_crypto_unit $(VLT_WAIVERS) rtl/crypto/crypto.vlt \
	  $(CRYPTO_UNIT_RTL)
	@$(SLANG) -q --top spw_crypto_unit $(CRYPTO_UNIT_RTL)
	@test -f $(CRYPTO_UNIT_REF) || { echo "test-crypto_unit: the reference package $(CRYPTO_UNIT_REF) is missing"; \
	  echo "0 passed, 1 failed"; exit 1; }
	@echo "test-crypto_unit: building the testbench, log in $(CRYPTO_UNIT_BUILD)/build.log"
	@$(VERILATOR) --binary -j 3 --assert --timing --timescale 1ns/1ps --top-module tb_spw_crypto_unit \
	  -Mdir $(CRYPTO_UNIT_BUILD)/obj -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(VLT_WAIVERS) rtl/crypto/crypto.vlt $(CRYPTO_UNIT_RTL) $(CRYPTO_UNIT_REF) \
	  dv/unit/crypto_unit/tb_spw_crypto_unit.sv > $(CRYPTO_UNIT_BUILD)/build.log 2>&1 \
	  || { tail -30 $(CRYPTO_UNIT_BUILD)/build.log; exit 1; }
	@echo "test-crypto_unit: running $(CRYPTO_UNIT_COUNT) random instructions on seed $(CRYPTO_UNIT_SEED)"
	@set -o pipefail; $(CRYPTO_UNIT_BUILD)/obj/Vtb_spw_crypto_unit +verilator+rand+reset+2 \
	  +verilator+seed+$(CRYPTO_UNIT_SEED) +count=$(CRYPTO_UNIT_COUNT) $(if $(STOP_ON_FAIL),+stop_on_fail) \
	  | grep -v 'Verilog \$$finish$$' | tee $(CRYPTO_UNIT_BUILD)/run.log
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(CRYPTO_UNIT_BUILD)/run.log
