`verilator_config
// Testbench arithmetic mixes int and longint on purpose
lint_off -rule WIDTHEXPAND -file "*dv/ref/ref_mem_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/ref/ref_mem_tb.sv"
