rtl/fpu/spw_fdiv_unit.sv
