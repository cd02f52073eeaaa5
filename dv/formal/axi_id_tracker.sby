[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL spw_pkg.sv spw_axi_id_tracker.sv spw_axi_id_tracker_formal.sv --top spw_axi_id_tracker_formal
prep -top spw_axi_id_tracker_formal

[files]
rtl/pkg/spw_pkg.sv
rtl/lsu/spw_axi_id_tracker.sv
dv/formal/spw_axi_id_tracker_formal.sv
