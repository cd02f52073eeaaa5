# Generic cell count of one block, module by module
yosys read_slang -f rtl/spw_vpu.f --top $::env(SIZE_TOP) -D SYNTHESIS --keep-hierarchy
yosys hierarchy -check -top $::env(SIZE_TOP)
yosys synth -top $::env(SIZE_TOP) -noabc -noshare
yosys tee -o $::env(SIZE_REPORT) stat
