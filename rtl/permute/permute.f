rtl/permute/spw_permute_unit.sv
