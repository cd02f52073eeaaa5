# Crypto cores: lint of each core and the unit test against the reference package

CRYPTO_BUILD := $(BUILD)/crypto
CRYPTO_CORES := spw_crypto_aes spw_crypto_sha2 spw_crypto_sm3 spw_crypto_sm4 spw_crypto_ghash
CRYPTO_RTL := -f rtl/pkg/pkg.f -f rtl/crypto/crypto.f
CRYPTO_REF := dv/ref/spw_ref_crypto_pkg.sv
CRYPTO_COUNT ?= 4000
CRYPTO_SEED ?= 17

TESTS += test-crypto
.PHONY: test-crypto
test-crypto:
	@mkdir -p $(CRYPTO_BUILD)
	@for core in $(CRYPTO_CORES); do \
	  echo "test-crypto: verilator -Wall and slang on $$core"; \
	  $(VERILATOR) --lint-only --quiet -Wall --top-module $$core $(VLT_WAIVERS) rtl/crypto/crypto.vlt $(CRYPTO_RTL) \
	    || exit 1; \
	  $(SLANG) -q --top $$core $(CRYPTO_RTL) || exit 1; \
	done
	@test -f $(CRYPTO_REF) || { echo "test-crypto: the reference package $(CRYPTO_REF) is missing"; \
	  echo "0 passed, 1 failed"; exit 1; }
	@echo "test-crypto: building the testbench, log in $(CRYPTO_BUILD)/build.log"
	@$(VERILATOR) --binary -j 3 --assert --timing --timescale 1ns/1ps --top-module tb_spw_crypto \
	  -Mdir $(CRYPTO_BUILD)/obj -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(VLT_WAIVERS) rtl/crypto/crypto.vlt $(CRYPTO_RTL) $(CRYPTO_REF) dv/unit/crypto/tb_spw_crypto.sv \
	  > $(CRYPTO_BUILD)/build.log 2>&1 || { tail -30 $(CRYPTO_BUILD)/build.log; exit 1; }
	@echo "test-crypto: running $(CRYPTO_COUNT) random requests per core and phase on seed $(CRYPTO_SEED)"
	@set -o pipefail; $(CRYPTO_BUILD)/obj/Vtb_spw_crypto +verilator+rand+reset+2 +verilator+seed+$(CRYPTO_SEED) \
	  +count=$(CRYPTO_COUNT) $(if $(STOP_ON_FAIL),+stop_on_fail) | grep -v 'Verilog \$$finish$$' \
	  | tee $(CRYPTO_BUILD)/run.log
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(CRYPTO_BUILD)/run.log
