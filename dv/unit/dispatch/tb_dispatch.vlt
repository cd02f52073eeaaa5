`verilator_config
// Testbench arithmetic mixes int, longint and narrow fields on purpose; widths are checked by the design lint only
lint_off -rule WIDTHEXPAND -file "*dv/unit/dispatch/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/dispatch/*"
