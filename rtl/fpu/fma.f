rtl/fpu/spw_fma_booth.sv
rtl/fpu/spw_fma_csa_tree.sv
rtl/fpu/spw_fma_adder.sv
rtl/fpu/spw_fma_multiplier.sv
rtl/fpu/spw_fma_unpack.sv
rtl/fpu/spw_fma_align.sv
rtl/fpu/spw_fma_lzc.sv
rtl/fpu/spw_fma_normalize.sv
rtl/fpu/spw_fma_round.sv
rtl/fpu/spw_fma_slot.sv
rtl/fpu/spw_fma_unit.sv
