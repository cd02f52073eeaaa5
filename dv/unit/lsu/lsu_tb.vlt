`verilator_config
// The testbench mixes int, longint and packed fields on purpose; the design lint covers widths
lint_off -rule WIDTHEXPAND -file "*dv/unit/lsu/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/lsu/*"
lint_off -rule CASEINCOMPLETE -file "*dv/unit/lsu/*"
