# M09 equivalence of the report queue under the dispatch allocation rule

[gold]
read_slang -D SYNTHESIS -f rtl/pkg/pkg.f rtl/pkg/spw_isa_pkg.sv rtl/dispatch/spw_dispatch_pkg.sv gold/rtl/dispatch/spw_report_queue.sv dv/mutants/m09_report_queue_rule.sv --top m09_report_queue_rule
prep -top m09_report_queue_rule
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -f rtl/pkg/pkg.f rtl/pkg/spw_isa_pkg.sv rtl/dispatch/spw_dispatch_pkg.sv rtl/dispatch/spw_report_queue.sv dv/mutants/m09_report_queue_rule.sv --top m09_report_queue_rule
prep -top m09_report_queue_rule
memory_map
opt_clean

# The discard flop differs in reset, so it is left unmatched. The rule's flop, the gated
# allocation and the pointer arithmetic are left unmatched too, and the pointers, the iid and
# the discard mask share one partition, so that the second step of the induction sees every
# pointer leave reset together with the discard flop.
[match *]
gold-nomatch u_queue.discard_q
gate-nomatch u_queue.discard_q
gold-nomatch first_q
gate-nomatch first_q
gold-nomatch u_queue.alloc_valid_i
gate-nomatch u_queue.alloc_valid_i
gold-nomatch u_queue.alloc_fire
gate-nomatch u_queue.alloc_fire
gold-nomatch u_queue.in_window
gate-nomatch u_queue.in_window
gold-nomatch u_queue.*offset
gate-nomatch u_queue.*offset
gold-nomatch u_queue.*distance
gate-nomatch u_queue.*distance
gold-nomatch u_queue.*_idx
gate-nomatch u_queue.*_idx

[partition *]
merge u_queue.alloc_ptr_q u_queue.*_ptr_q
merge u_queue.alloc_ptr_q discard_o
merge u_queue.alloc_ptr_q u_queue.discard_o
merge u_queue.alloc_ptr_q alloc_iid_o
merge u_queue.alloc_ptr_q u_queue.alloc_iid_o

[strategy sat]
use sat
depth 2
