TESTS += test-fp_add
.PHONY: test-fp_add

FP_ADD_BUILD := $(BUILD)/fp_add
FP_ADD_VECTORS := $(FP_ADD_BUILD)/vectors
FP_ADD_OPS := add sub min max feq flt fle class sgnj sgnjn sgnjx

# Vectors are generated at build time with fixed seeds, never committed
test-fp_add:
	@echo "fp_add: generating vectors in $(FP_ADD_VECTORS)"
	@mkdir -p $(FP_ADD_VECTORS)
	@seed=1; \
	( for fmt in f16 f32 f64; do for op in $(FP_ADD_OPS); do \
	    count=2000; case $$op in add|sub) count=5000;; esac; \
	    echo "--op $$op --fmt $$fmt --count $$count --seed $$seed --out $(FP_ADD_VECTORS)/$${op}_$${fmt}.vec"; \
	    seed=$$((seed + 1)); \
	  done; done; \
	  for fmt in f16 f32; do for op in add sub; do \
	    echo "--op $$op --fmt $$fmt --wide --count 3000 --seed $$seed --out $(FP_ADD_VECTORS)/$${op}_$${fmt}_w.vec"; \
	    echo "--op $$op --fmt $$fmt --wide --wide-a --count 3000 --seed $$((seed + 50)) --out $(FP_ADD_VECTORS)/$${op}_$${fmt}_wa.vec"; \
	    seed=$$((seed + 1)); \
	  done; done ) | xargs -P $(JOBS) -L 1 python3 dv/tests/gen_fp_vectors.py
	@echo "fp_add: building the testbench"
	$(VERILATOR) --binary -j 0 --assert --timing --top-module tb_fp_add -Mdir $(FP_ADD_BUILD)/obj -o tb_fp_add \
	  $(VLT_WAIVERS) -f rtl/pkg/pkg.f -f rtl/fpu/fp_add.f dv/unit/fp_add/tb_fp_add.sv > $(FP_ADD_BUILD)/build.log
	@echo "fp_add: running"
	$(FP_ADD_BUILD)/obj/tb_fp_add +verilator+rand+reset+2 +verilator+seed+11 +vecdir=$(FP_ADD_VECTORS) \
	  $(if $(STOP_ON_FAIL),+stop_on_fail)
