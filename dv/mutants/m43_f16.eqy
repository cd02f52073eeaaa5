# M43 equivalence of the F16 slot

[gold]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/pkg/spw_if_pkg.sv rtl/fpu/spw_fdiv_adder.sv rtl/fpu/spw_fdiv_lzc.sv rtl/fpu/spw_fdiv_unpack.sv rtl/fpu/spw_fdiv_prescale.sv rtl/fpu/spw_fdiv_digit.sv rtl/fpu/spw_fdiv_step.sv rtl/fpu/spw_fdiv_round.sv gold/rtl/fpu/spw_fdiv_slot.sv --top spw_fdiv_slot -G Fmt=spw_fp_pkg::FMT_F16
prep -top spw_fdiv_slot
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/pkg/spw_if_pkg.sv rtl/fpu/spw_fdiv_adder.sv rtl/fpu/spw_fdiv_lzc.sv rtl/fpu/spw_fdiv_unpack.sv rtl/fpu/spw_fdiv_prescale.sv rtl/fpu/spw_fdiv_digit.sv rtl/fpu/spw_fdiv_step.sv rtl/fpu/spw_fdiv_round.sv rtl/fpu/spw_fdiv_slot.sv --top spw_fdiv_slot -G Fmt=spw_fp_pkg::FMT_F16
prep -top spw_fdiv_slot
memory_map
opt_clean

[partition *]
merge *

[strategy sat]
use sat
depth 1
