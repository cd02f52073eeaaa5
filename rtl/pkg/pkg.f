rtl/pkg/spw_pkg.sv
rtl/pkg/spw_fp_pkg.sv
rtl/pkg/spw_if_pkg.sv
