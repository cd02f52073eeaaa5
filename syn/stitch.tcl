# Timing of the stitched full design
source $::env(SCRIPTS_DIR)/load.tcl

# Link the top and the unit netlists into one design
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach netlist $::env(SPW_NETLISTS) {
  puts "stitch: reading $netlist"
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# Report as after synthesis
source $::env(SPW_ROOT)/syn/timing.tcl
