# M55 equivalence of the fixed-point datapath

[gold]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/pkg/spw_if_pkg.sv rtl/lane/spw_int_pkg.sv rtl/lane/spw_int_seg_adder.sv gold/rtl/lane/spw_int_fixp.sv --top spw_int_fixp
prep -top spw_int_fixp
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/pkg/spw_if_pkg.sv rtl/lane/spw_int_pkg.sv rtl/lane/spw_int_seg_adder.sv rtl/lane/spw_int_fixp.sv --top spw_int_fixp
prep -top spw_int_fixp
memory_map
opt_clean

[partition *]
merge *

[strategy sat]
use sat
depth 1
