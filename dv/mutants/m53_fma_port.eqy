# M53 equivalence of the lane's FMA port with its ready input at one and at zero

[gold]
read_slang -D SYNTHESIS -f rtl/pkg/pkg.f rtl/lane/spw_lane_pkg.sv rtl/common/spw_fifo.sv rtl/lane/spw_lane_fu_port.sv dv/mutants/m53_fma_port.sv --top m53_fma_port -G Ready=1
prep -top m53_fma_port
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -f rtl/pkg/pkg.f rtl/lane/spw_lane_pkg.sv rtl/common/spw_fifo.sv rtl/lane/spw_lane_fu_port.sv dv/mutants/m53_fma_port.sv --top m53_fma_port -G Ready=0
prep -top m53_fma_port
memory_map
opt_clean

# The ready input differs by a constant, so it is never assumed equal
[match *]
gold-nomatch u_port.unit_ready_i
gate-nomatch u_port.unit_ready_i

[partition *]
merge *

[strategy sat]
use sat
depth 1
