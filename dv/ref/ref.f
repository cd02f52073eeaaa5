-f rtl/pkg/pkg.f
dv/ref/spw_ref_fp_pkg.sv
dv/ref/spw_ref_dec_pkg.sv
dv/ref/spw_ref_crypto_pkg.sv
dv/ref/spw_ref_pkg.sv
