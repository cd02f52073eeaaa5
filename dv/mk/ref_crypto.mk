# Crypto reference model: element-group examples and known-answer programs

TESTS += test-ref_crypto
.PHONY: test-ref_crypto

REF_CRYPTO_DIR := $(BUILD)/ref_crypto

test-ref_crypto:
	@mkdir -p $(REF_CRYPTO_DIR)
	@echo "test-ref_crypto: building the testbench"
	@$(VERILATOR) --binary -j $(JOBS) --assert -f dv/ref/ref.f dv/ref/spw_ref_crypto_pkg.sv \
	  --top-module ref_crypto_tb dv/unit/ref_crypto/ref_crypto_eg_tb.sv \
	  dv/unit/ref_crypto/ref_crypto_tb.sv --Mdir $(REF_CRYPTO_DIR)/obj -o ref_crypto_tb \
	  > $(REF_CRYPTO_DIR)/build.log 2>&1 || { cat $(REF_CRYPTO_DIR)/build.log; exit 1; }
	@echo "test-ref_crypto: running"
	@$(REF_CRYPTO_DIR)/obj/ref_crypto_tb
