rtl/lsu/spw_lsu_pkg.sv
rtl/lsu/spw_axi_id_tracker.sv
rtl/lsu/spw_lsu_credit.sv
rtl/lsu/spw_lsu_rdbuf.sv
rtl/lsu/spw_lsu_walk.sv
rtl/lsu/spw_lsu_elem_hold.sv
rtl/lsu/spw_lsu_index_buf.sv
rtl/lsu/spw_lsu_xlate.sv
rtl/lsu/spw_lsu_assembly.sv
rtl/lsu/spw_lsu_load.sv
rtl/lsu/spw_lsu_lane_rd.sv
rtl/lsu/spw_lsu_store_elem.sv
rtl/lsu/spw_lsu_store.sv
rtl/lsu/spw_lsu.sv
rtl/lsu/spw_trap_ctrl.sv
