TESTS += test-fcvt
.PHONY: test-fcvt

FCVT_BUILD := $(BUILD)/fcvt
FCVT_VECTORS := $(FCVT_BUILD)/vectors
FCVT_GEN := dv/unit/fcvt/gen_fcvt_vectors.py

# Vectors are generated at build time with fixed seeds, never committed
test-fcvt:
	@echo "fcvt: generating vectors in $(FCVT_VECTORS)"
	@rm -rf $(FCVT_VECTORS) && mkdir -p $(FCVT_VECTORS)
	@seed=100; \
	( for kind in $$(python3 $(FCVT_GEN) --list); do \
	    echo "--kind $$kind --count 1000 --seed $$seed --out $(FCVT_VECTORS)/$$kind.vec"; \
	    seed=$$((seed + 1)); \
	  done; \
	  echo "--kind rec7_f16 --exhaustive --out $(FCVT_VECTORS)/rec7_f16_all.vec"; \
	  echo "--kind rsqrt7_f16 --exhaustive --out $(FCVT_VECTORS)/rsqrt7_f16_all.vec" ) \
	  | xargs -P $(JOBS) -L 1 python3 $(FCVT_GEN) > $(FCVT_BUILD)/generate.log
	@for kind in $$(python3 $(FCVT_GEN) --list); do echo "$$kind $$kind.vec"; done > $(FCVT_VECTORS)/index.txt
	@echo "rec7_f16_all rec7_f16_all.vec" >> $(FCVT_VECTORS)/index.txt
	@echo "rsqrt7_f16_all rsqrt7_f16_all.vec" >> $(FCVT_VECTORS)/index.txt
	@echo "fcvt: $$(wc -l < $(FCVT_VECTORS)/index.txt) vector files"
	@echo "fcvt: building the testbench"
	$(VERILATOR) --binary -j 2 -O0 --assert --timing --top-module tb_fcvt_unit -Mdir $(FCVT_BUILD)/obj -o tb_fcvt_unit \
	  -CFLAGS -O0 $(VLT_WAIVERS) -f rtl/pkg/pkg.f rtl/fpu/spw_fp_add_lzc.sv -f rtl/fpu/fcvt.f \
	  dv/unit/fcvt/tb_fcvt_unit.sv > $(FCVT_BUILD)/build.log
	@echo "fcvt: running"
	$(FCVT_BUILD)/obj/tb_fcvt_unit +verilator+rand+reset+2 +verilator+seed+13 +vecdir=$(FCVT_VECTORS) \
	  $(if $(STOP_ON_FAIL),+stop_on_fail)
