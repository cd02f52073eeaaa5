TESTS += test-fcvt
.PHONY: test-fcvt test-fcvt-sweep

FCVT_BUILD := $(BUILD)/fcvt
FCVT_VECTORS := $(FCVT_BUILD)/vectors
FCVT_SWEEP := $(FCVT_BUILD)/sweep
FCVT_GEN := dv/unit/fcvt/gen_fcvt_vectors.py
FCVT_SPIKE = $(or $(SPIKE),$(BUILD)/sw/spike/riscv/data/bin/spike)
FCVT_CC = $(or $(RISCV_CC),riscv64-unknown-elf-gcc)

define fcvt_build_tb
	@echo "fcvt: building the testbench"
	$(VERILATOR) --binary -j 2 --assert --timing --top-module tb_fcvt_unit -Mdir $(FCVT_BUILD)/obj -o tb_fcvt_unit \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" $(VLT_WAIVERS) -f rtl/pkg/pkg.f \
	  rtl/fpu/spw_fp_add_lzc.sv -f rtl/fpu/fcvt.f dv/unit/fcvt/tb_fcvt_unit.sv > $(FCVT_BUILD)/build.log
endef

# Vectors are generated at build time with fixed seeds, never committed
test-fcvt:
	@echo "fcvt: generating vectors in $(FCVT_VECTORS)"
	@rm -rf $(FCVT_VECTORS) && mkdir -p $(FCVT_VECTORS)
	@seed=100; \
	( for kind in $$(python3 $(FCVT_GEN) --list); do \
	    count=1000; case $$kind in *bf16*) count=20000;; esac; \
	    echo "--kind $$kind --count $$count --seed $$seed --out $(FCVT_VECTORS)/$$kind.vec"; \
	    seed=$$((seed + 1)); \
	  done; \
	  echo "--kind rec7_f16 --exhaustive --out $(FCVT_VECTORS)/rec7_f16_all.vec"; \
	  echo "--kind rsqrt7_f16 --exhaustive --out $(FCVT_VECTORS)/rsqrt7_f16_all.vec"; \
	  echo "--kind wcvtbf16_bf16 --exhaustive --out $(FCVT_VECTORS)/wcvtbf16_bf16_all.vec"; \
	  echo "--kind ncvtbf16_f32 --directed --out $(FCVT_VECTORS)/ncvtbf16_f32_directed.vec" ) \
	  | xargs -P $(JOBS) -L 1 python3 $(FCVT_GEN) > $(FCVT_BUILD)/generate.log
	@for kind in $$(python3 $(FCVT_GEN) --list); do echo "$$kind $$kind.vec"; done > $(FCVT_VECTORS)/index.txt
	@echo "rec7_f16_all rec7_f16_all.vec" >> $(FCVT_VECTORS)/index.txt
	@echo "rsqrt7_f16_all rsqrt7_f16_all.vec" >> $(FCVT_VECTORS)/index.txt
	@echo "wcvtbf16_bf16_all wcvtbf16_bf16_all.vec" >> $(FCVT_VECTORS)/index.txt
	@echo "ncvtbf16_f32_directed ncvtbf16_f32_directed.vec" >> $(FCVT_VECTORS)/index.txt
	@echo "fcvt: $$(wc -l < $(FCVT_VECTORS)/index.txt) vector files"
	$(fcvt_build_tb)
	@echo "fcvt: running"
	$(FCVT_BUILD)/obj/tb_fcvt_unit +verilator+rand+reset+2 +verilator+seed+13 +vecdir=$(FCVT_VECTORS) \
	  $(if $(STOP_ON_FAIL),+stop_on_fail)

# Spike's vfrec7 and vfrsqrt7 results for the inputs of the software estimate sweep, outside CI
test-fcvt-sweep:
	@test -x "$(FCVT_SPIKE)" || { echo "fcvt: Spike is missing at $(FCVT_SPIKE) (dv/sw/install_spike.sh installs it)"; \
	  echo "0 passed, 1 failed"; exit 1; }
	@rm -rf $(FCVT_SWEEP) && mkdir -p $(FCVT_SWEEP)
	@echo "fcvt: running the estimate sweep on Spike"
	python3 dv/sw/estimate_sweep.py inputs --out $(FCVT_SWEEP)/inputs.bin
	$(FCVT_CC) -O2 -march=rv64gcv_zvfh -mabi=lp64d -mcmodel=medany -nostdlib -nostartfiles -T dv/sw/link.ld \
	  -DSWEEP_INPUTS='"$(FCVT_SWEEP)/inputs.bin"' dv/sw/start.S dv/sw/estimate_sweep.c dv/sw/sweep_data.S \
	  -o $(FCVT_SWEEP)/sweep.elf
	$(FCVT_SPIKE) --isa=rv64gcv_zvfh_zvl512b +signature=$(FCVT_SWEEP)/signature.txt +signature-granularity=16 \
	  $(FCVT_SWEEP)/sweep.elf
	python3 dv/sw/estimate_sweep.py vectors --inputs $(FCVT_SWEEP)/inputs.bin --signature $(FCVT_SWEEP)/signature.txt \
	  --out $(FCVT_SWEEP)/sweep.txt
	python3 dv/unit/fcvt/sweep_to_vectors.py --sweep $(FCVT_SWEEP)/sweep.txt --outdir $(FCVT_SWEEP)
	$(fcvt_build_tb)
	@echo "fcvt: running"
	$(FCVT_BUILD)/obj/tb_fcvt_unit +verilator+rand+reset+2 +verilator+seed+13 +vecdir=$(FCVT_SWEEP) \
	  $(if $(STOP_ON_FAIL),+stop_on_fail)
