# M16 equivalence of the F64 slot

[gold]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/fpu/spw_fma_adder.sv rtl/fpu/spw_fma_unpack.sv rtl/fpu/spw_fma_align.sv rtl/fpu/spw_fma_lzc.sv rtl/fpu/spw_fma_normalize.sv rtl/fpu/spw_fma_round.sv gold/rtl/fpu/spw_fma_slot.sv --top spw_fma_slot -G Fmt=spw_fp_pkg::FMT_F64
prep -top spw_fma_slot

[gate]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/fpu/spw_fma_adder.sv rtl/fpu/spw_fma_unpack.sv rtl/fpu/spw_fma_align.sv rtl/fpu/spw_fma_lzc.sv rtl/fpu/spw_fma_normalize.sv rtl/fpu/spw_fma_round.sv rtl/fpu/spw_fma_slot.sv --top spw_fma_slot -G Fmt=spw_fp_pkg::FMT_F64
prep -top spw_fma_slot

[partition *]
merge *

[strategy sat]
use sat
depth 1
