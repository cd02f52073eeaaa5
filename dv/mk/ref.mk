# Reference model: FP arithmetic against softfloat vectors, legality and vsetvl cases

TESTS += test-ref_fp
.PHONY: test-ref_fp

REF_DIR := $(BUILD)/ref
REF_VECTOR_DIR := $(REF_DIR)/vectors
REF_VECTOR_COUNT ?= 3000
REF_SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+7

# op:source:destination:wide-a, one vector file each
REF_FP_CASES := \
  $(foreach op,add sub mul fma min max feq flt fle class sgnj sgnjn sgnjx, \
    $(foreach fmt,f16 f32 f64,$(op):$(fmt):$(fmt):0)) \
  $(foreach op,add sub mul fma,$(op):f16:f32:0 $(op):f32:f64:0) \
  $(foreach op,add sub,$(op):f16:f32:1 $(op):f32:f64:1)

# op:source:destination for divide, square root and conversions
REF_EXTRA_CASES := \
  $(foreach fmt,f16 f32 f64,div:$(fmt):$(fmt) sqrt:$(fmt):$(fmt)) \
  cvt:f16:f32 cvt:f32:f64 cvt:f32:f16 cvt:f64:f32 rod:f32:f16 rod:f64:f32 \
  $(foreach op,f2i f2u,$(op):f16:8 $(op):f16:16 $(op):f16:32 $(op):f32:16 $(op):f32:32 \
    $(op):f32:64 $(op):f64:32 $(op):f64:64) \
  $(foreach op,i2f u2f,$(op):8:f16 $(op):16:f16 $(op):32:f16 $(op):16:f32 $(op):32:f32 \
    $(op):64:f32 $(op):32:f64 $(op):64:f64)

REF_VERILATOR := $(VERILATOR) --binary -j $(JOBS) --assert -f dv/ref/ref.f

test-ref_fp:
	@mkdir -p $(REF_VECTOR_DIR)
	@echo "test-ref_fp: generating $(words $(REF_FP_CASES)) FP vector files"
	@set -o pipefail; rm -f $(REF_DIR)/fp_list.txt; seed=1; \
	for spec in $(REF_FP_CASES); do \
	  IFS=: read op fmt dst wide_a <<< "$$spec"; \
	  file=$(REF_VECTOR_DIR)/$$op-$$fmt-$$dst-$$wide_a.txt; \
	  flags=""; \
	  if [ "$$fmt" != "$$dst" ]; then flags="--wide"; fi; \
	  if [ "$$wide_a" = 1 ]; then flags="$$flags --wide-a"; fi; \
	  echo "$$op $$fmt $$dst $$wide_a $$file" >> $(REF_DIR)/fp_list.txt; \
	  echo "--op $$op --fmt $$fmt $$flags --count $(REF_VECTOR_COUNT) --seed $$seed --out $$file"; \
	  seed=$$((seed + 1)); \
	done | xargs -P $(JOBS) -L 1 python3 dv/tests/gen_fp_vectors.py > $(REF_DIR)/gen.log
	@echo "test-ref_fp: generating $(words $(REF_EXTRA_CASES)) divide, square root and conversion files"
	@set -o pipefail; seed=101; \
	for spec in $(REF_EXTRA_CASES); do \
	  IFS=: read op src dst <<< "$$spec"; \
	  file=$(REF_VECTOR_DIR)/$$op-$$src-$$dst.txt; \
	  list_op=$$op; \
	  if [ "$$op" = rod ]; then list_op=cvt; fi; \
	  echo "$$list_op $$src $$dst 0 $$file" >> $(REF_DIR)/fp_list.txt; \
	  echo "--op $$op --src $$src --dst $$dst --count $(REF_VECTOR_COUNT) --seed $$seed --out $$file"; \
	  seed=$$((seed + 1)); \
	done | xargs -P $(JOBS) -L 1 python3 dv/unit/ref_fp/gen_ref_fp_extra.py >> $(REF_DIR)/gen.log
	@echo "test-ref_fp: generating BF16 conversion and multiply-add files"
	@set -o pipefail; \
	for spec in wcvt:cvt:bf16:f32:201 ncvt:cvt:f32:bf16:202 fma:fma:bf16:f32:203; do \
	  IFS=: read op list_op src dst seed <<< "$$spec"; \
	  file=$(REF_VECTOR_DIR)/bf16-$$op.txt; \
	  echo "$$list_op $$src $$dst 0 $$file" >> $(REF_DIR)/fp_list.txt; \
	  python3 dv/unit/ref_fp/gen_ref_bf16.py --op $$op --count $(REF_VECTOR_COUNT) --seed $$seed \
	    --out $$file >> $(REF_DIR)/gen.log || exit 1; \
	done
	@echo "test-ref_fp: generating integer and fixed-point vectors"
	@python3 dv/unit/ref_fp/gen_ref_int_vectors.py --count 100 --seed 11 \
	  --out $(REF_VECTOR_DIR)/int.txt >> $(REF_DIR)/gen.log
	@echo "test-ref_fp: generating FP reduction vectors and integer group vectors"
	@python3 dv/unit/ref_fp/gen_ref_red_vectors.py --count 300 --seed 13 \
	  --out $(REF_VECTOR_DIR)/red.txt >> $(REF_DIR)/gen.log
	@python3 dv/unit/ref_fp/gen_ref_int_groups.py --count 8 --seed 17 \
	  --out $(REF_VECTOR_DIR)/int_groups.txt >> $(REF_DIR)/gen.log
	@echo "test-ref_fp: building the testbench"
	@$(REF_VERILATOR) --top-module ref_tb dv/unit/ref_fp/ref_fp_tb.sv \
	  dv/unit/ref_fp/ref_directed_tb.sv dv/unit/ref_fp/ref_tb.sv \
	  --Mdir $(REF_DIR)/obj -o ref_tb > $(REF_DIR)/build.log 2>&1 || \
	  { cat $(REF_DIR)/build.log; exit 1; }
	@echo "test-ref_fp: running FP vectors, legality, vsetvl and smoke cases"
	@$(REF_DIR)/obj/ref_tb $(REF_SIM_ARGS) +list=$(REF_DIR)/fp_list.txt \
	  +int_vectors=$(REF_VECTOR_DIR)/int.txt +red_vectors=$(REF_VECTOR_DIR)/red.txt \
	  +int_groups=$(REF_VECTOR_DIR)/int_groups.txt

# Reference model memory accesses against expected values written from the specification
TESTS += test-ref_mem
.PHONY: test-ref_mem

test-ref_mem:
	@mkdir -p $(REF_DIR)/mem
	@echo "test-ref_mem: building the memory access checks"
	@$(REF_VERILATOR) dv/ref/ref_mem.vlt --top-module ref_mem_tb dv/ref/ref_mem_tb.sv \
	  --Mdir $(REF_DIR)/mem/obj -o ref_mem_tb > $(REF_DIR)/mem/build.log 2>&1 || \
	  { cat $(REF_DIR)/mem/build.log; exit 1; }
	@echo "test-ref_mem: strided, indexed, segment, fault-only-first and trap cases"
	@set -o pipefail; $(REF_DIR)/mem/obj/ref_mem_tb | grep -v '^- '
