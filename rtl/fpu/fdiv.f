rtl/fpu/spw_fdiv_adder.sv
rtl/fpu/spw_fdiv_lzc.sv
rtl/fpu/spw_fdiv_unpack.sv
rtl/fpu/spw_fdiv_prescale.sv
rtl/fpu/spw_fdiv_digit.sv
rtl/fpu/spw_fdiv_step.sv
rtl/fpu/spw_fdiv_round.sv
rtl/fpu/spw_fdiv_slot.sv
rtl/fpu/spw_fdiv_unit.sv
