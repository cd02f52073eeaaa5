# M33 equivalence of the 16-bit conversion slot under the unit's input rules

[gold]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/fpu/spw_fp_add_lzc.sv rtl/fpu/spw_fcvt_unpack.sv rtl/fpu/spw_fcvt_pack.sv gold/rtl/fpu/spw_fcvt_slot.sv dv/mutants/m33_fcvt_slot_legal.sv --top m33_fcvt_slot_legal -G DstW=16
prep -top m33_fcvt_slot_legal -flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/fpu/spw_fp_add_lzc.sv rtl/fpu/spw_fcvt_unpack.sv rtl/fpu/spw_fcvt_pack.sv rtl/fpu/spw_fcvt_slot.sv dv/mutants/m33_fcvt_slot_legal.sv --top m33_fcvt_slot_legal -G DstW=16
prep -top m33_fcvt_slot_legal -flatten
memory_map
opt_clean

# The absent format's sign and the source mux differ on loads that the rules exclude, so only
# the registers behind the gated load are compared
[match *]
gold-nomatch u_slot.fp_sign
gold-nomatch u_slot.sign

[partition *]
merge *

[strategy sat]
use sat
depth 1
