rtl/fpu/spw_fcvt_unpack.sv
rtl/fpu/spw_fcvt_pack.sv
rtl/fpu/spw_fcvt_slot.sv
rtl/fpu/spw_fcvt_estimate_table.sv
rtl/fpu/spw_fcvt_estimate.sv
rtl/fpu/spw_fcvt_unit.sv
