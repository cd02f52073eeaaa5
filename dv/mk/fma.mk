# FMA unit test with softfloatpy vectors and directed cases

FMA_BUILD = $(BUILD)/fma
FMA_SEED ?= 3
# Operation, source format, widening, count and generator seed
FMA_RANDOM_SETS = "fma f16 0 20000 101" "fma f32 0 20000 102" "fma f64 0 20000 103" \
	"fma f16 1 20000 104" "fma f32 1 20000 105" "mul f16 0 5000 106" "mul f32 0 5000 107" \
	"mul f64 0 5000 108" "mul f16 1 5000 109" "mul f32 1 5000 110" "fma bf16 1 20000 111"
FMA_DIRECTED_SETS = "fma f16 0" "fma f32 0" "fma f64 0" "fma f16 1" "fma f32 1" "mul f16 0" \
	"mul f32 0" "mul f64 0" "mul f16 1" "mul f32 1" "fma bf16 1"

TESTS += test-fma
.PHONY: test-fma
test-fma:
	@mkdir -p $(FMA_BUILD)
	@echo "test-fma: generating vectors in $(FMA_BUILD)"
	@set -e; rm -f $(FMA_BUILD)/manifest.txt; pids=""; \
	for set in $(FMA_RANDOM_SETS); do \
	  set -- $$set; file=$(FMA_BUILD)/random_$$1_$$2_$$3.txt; \
	  python3 dv/tests/gen_fp_vectors.py --op $$1 --fmt $$2 $$([ $$3 = 1 ] && echo --wide) \
	    --count $$4 --seed $$5 --out $$file & pids="$$pids $$!"; \
	  echo "$$1 $$2 $$3 $$file" >> $(FMA_BUILD)/manifest.txt; \
	done; \
	for set in $(FMA_DIRECTED_SETS); do \
	  set -- $$set; file=$(FMA_BUILD)/directed_$$1_$$2_$$3.txt; \
	  python3 dv/unit/fma/fma_directed.py --op $$1 --fmt $$2 $$([ $$3 = 1 ] && echo --wide) \
	    --out $$file & pids="$$pids $$!"; \
	  echo "$$1 $$2 $$3 $$file" >> $(FMA_BUILD)/manifest.txt; \
	done; \
	for pid in $$pids; do wait $$pid; done
	@echo "test-fma: building the testbench"
	$(VERILATOR) --binary -j 0 --assert -Wall --top-module tb_fma_unit -Mdir $(FMA_BUILD)/obj \
	  $(VLT_WAIVERS) -f rtl/pkg/pkg.f -f rtl/fpu/fma.f dv/unit/fma/tb_fma_unit.sv > $(FMA_BUILD)/build.log
	@echo "test-fma: running"
	@set -o pipefail; $(FMA_BUILD)/obj/Vtb_fma_unit +manifest=$(FMA_BUILD)/manifest.txt \
	  +seed=$(FMA_SEED) +verilator+rand+reset+2 +verilator+seed+$(FMA_SEED) +verilator+quiet \
	  $(if $(STOP_ON_FAIL),+stop_on_fail) | grep -v 'Verilog \$$finish$$' | tee $(FMA_BUILD)/run.log
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(FMA_BUILD)/run.log
