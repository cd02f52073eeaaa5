rtl/lane/spw_lane_pkg.sv
rtl/lane/spw_lane_arbiter.sv
rtl/lane/spw_lane_vrf.sv
rtl/lane/spw_operand_collector.sv
rtl/lane/spw_lane_fu_port.sv
rtl/lane/spw_lane_writeback.sv
rtl/lane/spw_int_pkg.sv
rtl/lane/spw_int_seg_adder.sv
rtl/lane/spw_int_csa_level.sv
rtl/lane/spw_int_mul.sv
rtl/lane/spw_int_clmul.sv
rtl/lane/spw_int_div.sv
rtl/lane/spw_int_fixp.sv
rtl/lane/spw_int_unit.sv
rtl/lane/spw_lane.sv
