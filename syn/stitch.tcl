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

# Check recovery and removal, which OpenSTA can leave out
set sta_recovery_removal_checks_enabled 1

# Buffer the synchronized reset as a balanced tree
# Synthesis leaves one driver on every asynchronous reset pin of the design, which no layout
# keeps. Give every pin the same number of BUFx4 stages at a fanout of 16, grouping the pins in
# name order so that a buffer serves one module.
set tree_cell BUFx4_ASAP7_75t_R
set tree_fanout 16

# Add the wire on late arrivals only
# The tree has no wire parasitics before placement, so removal sees its earliest arrival.
# Recovery also gets 800 um of signal wire with a BUFx4 every 100 um, the distance from the
# block's centre to a corner.
set tree_wire { WC 920 BC 540 }

# Find the net with the most asynchronous set and reset pins, leaving out tie cells
set nets [dict create]
foreach pin [all_registers -async_pins] {
  dict lappend nets [get_full_name [get_nets -of_objects $pin]] $pin
}
set reset_net ""
set loads {}
dict for {name pins} $nets {
  set net [get_nets -of_objects [lindex $pins 0]]
  set driver [get_pins -of_objects $net -filter "direction == output"]
  if { [llength $driver] == 1
    && [string match TIE* [get_property [get_cells -of_objects $driver] ref_name]] } {
    continue
  }
  puts "stitch: [llength $pins] asynchronous set or reset pins on $name"
  if { [llength $pins] > [llength $loads] } {
    set reset_net $net
    set loads $pins
  }
}
if { $reset_net eq "" } {
  error "stitch: no asynchronous reset net"
}
set root [get_pins -of_objects $reset_net -filter "direction == output"]

# Split the loads evenly one level at a time, so that every pin sees the same number of buffers
set named {}
foreach pin $loads {
  lappend named [list [get_full_name $pin] $pin]
}
set loads [lmap pair [lsort -index 0 $named] { lindex $pair 1 }]
set level 0
while { [llength $loads] > $tree_fanout } {
  set count [llength $loads]
  set buffers [expr { ($count + $tree_fanout - 1) / $tree_fanout }]
  set inputs {}
  for { set index 0 } { $index < $buffers } { incr index } {
    set group [lrange $loads [expr { $index * $count / $buffers }] \
      [expr { ($index + 1) * $count / $buffers - 1 }]]
    set name reset_tree_${level}_$index
    set buffer [insert_buffer -buffer_cell $tree_cell -net $reset_net -buffer_name $name \
      -net_name $name -load_pins $group]
    lappend inputs [get_pins -of_objects $buffer -filter "direction == input"]
  }
  set loads $inputs
  incr level
  puts "stitch: reset tree level $level has [llength $inputs] buffers"
}
dict for {scene wire} $tree_wire {
  set_assigned_delay -net -max -scene $scene -from $root -to $loads $wire
}
puts "stitch: [get_full_name $reset_net] buffered in $level levels below [get_full_name $root]"

# Report as after synthesis
source $::env(SPW_ROOT)/syn/timing.tcl
