`verilator_config
// The package holds the latency of every core, and each core uses its own
lint_off -rule UNUSEDPARAM -file "*rtl/crypto/spw_crypto_pkg.sv"
// The S-box tables are listed from index 0, in the order of the specification
lint_off -rule ASCRANGE -file "*rtl/crypto/spw_crypto_*_sbox.sv"
// The rotate helper shifts a doubled word and keeps only its upper half
lint_off -rule UNUSEDSIGNAL -file "*rtl/crypto/spw_crypto_pkg.sv"
