# Sparwood-VPU timing constraints, in picoseconds
set clk_period 2500
set io_max_pct 0.3
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Make rst_ni a false path at the top level only, where it feeds nothing but the reset
# synchronizer. In a unit run the port carries the synchronized reset, so its recovery is timed.
if { $::env(DESIGN_NAME) eq "spw_vpu" } {
  set_false_path -from [get_ports rst_ni]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $io_max_pct}] -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * $io_max_pct}] -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
