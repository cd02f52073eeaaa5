`verilator_config
// The package holds the latency of every core, and each core uses its own
lint_off -rule UNUSEDPARAM -file "*rtl/crypto/spw_crypto_pkg.sv"
// The field package holds the matrices of both S-boxes, and each S-box uses its own
lint_off -rule UNUSEDPARAM -file "*rtl/crypto/spw_crypto_field_pkg.sv"
// The rotate helper shifts a doubled word and keeps only its upper half
lint_off -rule UNUSEDSIGNAL -file "*rtl/crypto/spw_crypto_pkg.sv"
