`verilator_config
// Testbench arithmetic mixes int and longint on purpose; widths are checked by the design lint only
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
