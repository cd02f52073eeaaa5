# Crypto reference model: element-group examples, legality, whole instructions and known-answer
# programs against Python's cryptography and hashlib

TESTS += test-ref_crypto
.PHONY: test-ref_crypto

REF_CRYPTO_DIR := $(BUILD)/ref_crypto
REF_CRYPTO_SOURCES := dv/unit/ref_crypto/ref_crypto_eg_tb.sv \
  dv/unit/ref_crypto/ref_crypto_insn_tb.sv dv/unit/ref_crypto/ref_crypto_kat_tb.sv \
  dv/unit/ref_crypto/ref_crypto_tb.sv

test-ref_crypto:
	@mkdir -p $(REF_CRYPTO_DIR)/kat
	@echo "test-ref_crypto: generating the known answers"
	@rm -f $(REF_CRYPTO_DIR)/kat/*.txt
	@python3 dv/tests/cases/crypto/gen_crypto_kat.py --seed 1 --out $(REF_CRYPTO_DIR)/kat || \
	  { echo "test-ref_crypto: FAILED, the generator could not write every known-answer file"; exit 1; }
	@echo "test-ref_crypto: building the testbench"
	@$(VERILATOR) --binary -j $(JOBS) --assert -f dv/ref/ref.f --top-module ref_crypto_tb \
	  $(REF_CRYPTO_SOURCES) --Mdir $(REF_CRYPTO_DIR)/obj -o ref_crypto_tb \
	  > $(REF_CRYPTO_DIR)/build.log 2>&1 || { cat $(REF_CRYPTO_DIR)/build.log; exit 1; }
	@echo "test-ref_crypto: running"
	@$(REF_CRYPTO_DIR)/obj/ref_crypto_tb +verilator+seed+5 +kat_dir=$(REF_CRYPTO_DIR)/kat
