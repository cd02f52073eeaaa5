# Sparwood-VPU timing constraints, in picoseconds
set clk_period 2500
set io_max_pct 0.3
set io_min 20
set unit_skew 30

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Make rst_ni a false path at the top level only, where it feeds nothing but the reset
# synchronizer. In a unit run the port carries the synchronized reset, so its recovery is timed.
if { $::env(DESIGN_NAME) eq "spw_vpu" } {
  set_false_path -from [get_ports rst_ni]
}

# Pick the port reference register
# Port delays count from the clock's arrival at one of the block's own register clock pins, so
# after CTS a port path sees this block's own tree latency at each corner, as a path to a
# neighbouring unit on the shared tree would. One set_clock_latency cannot do this, because the
# tree latency of a block differs between WC and BC. The first clock pin by name is taken, so the
# choice does not depend on the RTL, and the flow keeps it by name in the SDC of every later stage.
# A netlist without registers keeps the ideal clock as reference.
set reference_pins [dict create]
foreach pin [all_registers -clock clk -clock_pins] {
  dict set reference_pins [get_full_name $pin] $pin
}
set reference_args {}
if { [dict size $reference_pins] > 0 } {
  set reference_name [lindex [lsort -dictionary [dict keys $reference_pins]] 0]
  set reference_args [list -reference_pin [dict get $reference_pins $reference_name]]
  puts "constraint: ports of $::env(DESIGN_NAME) timed from $reference_name"
} else {
  puts "constraint: ports of $::env(DESIGN_NAME) timed from the ideal clock"
}

# Add the skew between units to port paths
# SDC has no clock uncertainty for port paths alone, so the skew between units is added to the
# maximum port delays and taken from the minimum ones, which gives the same slack.
set io_max_path [expr {$clk_period * $io_max_pct + $unit_skew}]
set io_min_path [expr {$io_min - $unit_skew}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_path -clock clk {*}$reference_args $data_inputs
set_input_delay -min $io_min_path -clock clk {*}$reference_args $data_inputs
set_output_delay -max $io_max_path -clock clk {*}$reference_args [all_outputs]
set_output_delay -min $io_min_path -clock clk {*}$reference_args [all_outputs]
