# M09 rule of the dispatch unit at the first clock edge after reset

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS spw_pkg.sv spw_fp_pkg.sv spw_if_pkg.sv spw_isa_pkg.sv spw_fifo.sv spw_dispatch_pkg.sv spw_decode.sv spw_legality.sv spw_vset_exec.sv spw_decode_stage.sv spw_csr_file.sv spw_layout_tags.sv spw_report_queue.sv spw_dispatch.sv m09_dispatch_rule.sv --top m09_dispatch_rule
prep -top m09_dispatch_rule
setundef -undriven -anyseq

[files]
rtl/pkg/spw_pkg.sv
rtl/pkg/spw_fp_pkg.sv
rtl/pkg/spw_if_pkg.sv
rtl/pkg/spw_isa_pkg.sv
rtl/common/spw_fifo.sv
rtl/dispatch/spw_dispatch_pkg.sv
rtl/dispatch/spw_decode.sv
rtl/dispatch/spw_legality.sv
rtl/dispatch/spw_vset_exec.sv
rtl/dispatch/spw_decode_stage.sv
rtl/dispatch/spw_csr_file.sv
rtl/dispatch/spw_layout_tags.sv
rtl/dispatch/spw_report_queue.sv
rtl/dispatch/spw_dispatch.sv
dv/mutants/m09_dispatch_rule.sv
