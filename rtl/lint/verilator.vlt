`verilator_config
// Assertions sample the synchronized reset in disable iff, which is not a synchronous use of the net
lint_off -rule SYNCASYNCNET
