-f rtl/crypto/crypto_unit.f
rtl/permute/spw_perm_reader.sv
rtl/permute/spw_perm_move.sv
rtl/permute/spw_perm_slide.sv
rtl/permute/spw_perm_mask_eg.sv
rtl/permute/spw_perm_engine.sv
rtl/permute/spw_reduce_int_alu.sv
rtl/permute/spw_reduce_unit.sv
rtl/permute/spw_permute_unit.sv
