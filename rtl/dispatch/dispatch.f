rtl/pkg/spw_isa_pkg.sv
rtl/dispatch/spw_dispatch_pkg.sv
rtl/dispatch/spw_decode.sv
rtl/dispatch/spw_legality.sv
rtl/dispatch/spw_vset_exec.sv
rtl/dispatch/spw_decode_stage.sv
rtl/dispatch/spw_csr_file.sv
rtl/dispatch/spw_layout_tags.sv
rtl/dispatch/spw_report_queue.sv
rtl/dispatch/spw_dispatch.sv
