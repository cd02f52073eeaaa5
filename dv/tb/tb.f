+incdir+dv/tb
dv/tb/tb.vlt
dv/tb/spw_tb_pkg.sv
dv/tb/spw_axi_mem_bfm.sv
dv/tb/spw_tlb_bfm.sv
dv/tb/spw_core_bfm.sv
dv/tb/spw_order_monitor.sv
dv/sw/spw_sw_trace_pkg.sv
dv/formal/spw_scoreboard_window.sv
dv/sva/spw_scoreboard_sva.sv
dv/sva/spw_axi_id_tracker_sva.sv
dv/unit/ref_crypto/ref_crypto_kat_tb.sv
dv/tb/tb_top.sv
