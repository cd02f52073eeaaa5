# Structural elaboration check of the whole design
yosys read_slang -f rtl/spw_vpu.f --top spw_vpu -D SYNTHESIS
yosys hierarchy -check -top spw_vpu
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
