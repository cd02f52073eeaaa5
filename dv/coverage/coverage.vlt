`verilator_config
// Keep line coverage to the design, the testbench and reference model only slow the runs down
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/ref/*"
coverage_off -file "*dv/sw/*"
coverage_off -file "*dv/sva/*"
coverage_off -file "*dv/formal/*"
coverage_off -file "*dv/coverage/*"
