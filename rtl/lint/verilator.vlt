`verilator_config
// Assertions sample the synchronized reset in disable iff, which is not a synchronous use of the net
lint_off -rule SYNCASYNCNET
// Shared packages define constants and helpers for every unit, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
// The crypto package holds the latency of every core, and each core uses its own
lint_off -rule UNUSEDPARAM -file "*rtl/crypto/spw_crypto_pkg.sv"
// The field package holds the matrices of both S-boxes, and each S-box uses its own
lint_off -rule UNUSEDPARAM -file "*rtl/crypto/spw_crypto_field_pkg.sv"
// The rotate helper shifts a doubled word and keeps only its upper half
lint_off -rule UNUSEDSIGNAL -file "*rtl/crypto/spw_crypto_pkg.sv"
