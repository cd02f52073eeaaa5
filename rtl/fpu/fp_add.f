rtl/fpu/spw_fp_add_lzc.sv
rtl/fpu/spw_fp_add_widen.sv
rtl/fpu/spw_fp_add_far.sv
rtl/fpu/spw_fp_add_close.sv
rtl/fpu/spw_fp_add_core.sv
rtl/fpu/spw_fp_add_misc.sv
rtl/fpu/spw_fp_add_unit.sv
