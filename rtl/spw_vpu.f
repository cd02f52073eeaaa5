-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/fpu/fpu.f
-f rtl/lane/lane.f
-f rtl/dispatch/dispatch.f
-f rtl/sequencer/sequencer.f
-f rtl/lsu/lsu.f
-f rtl/permute/permute.f
rtl/top/spw_vpu.sv
