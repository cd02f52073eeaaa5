rtl/fpu/spw_fcvt_unit.sv
