# M36 equivalence of the 32-bit conversion slot

[gold]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/fpu/spw_fp_add_lzc.sv rtl/fpu/spw_fcvt_unpack.sv rtl/fpu/spw_fcvt_pack.sv gold/rtl/fpu/spw_fcvt_slot.sv --top spw_fcvt_slot -G DstW=32
prep -top spw_fcvt_slot
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/fpu/spw_fp_add_lzc.sv rtl/fpu/spw_fcvt_unpack.sv rtl/fpu/spw_fcvt_pack.sv rtl/fpu/spw_fcvt_slot.sv --top spw_fcvt_slot -G DstW=32
prep -top spw_fcvt_slot
memory_map
opt_clean

[partition *]
merge *

[strategy sat]
use sat
depth 1
