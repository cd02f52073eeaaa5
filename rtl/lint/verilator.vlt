`verilator_config
// Assertions sample the synchronized reset in disable iff, which is not a synchronous use of the net
lint_off -rule SYNCASYNCNET
// Shared packages define constants and helpers for every unit, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
