# Timing summary of one flow stage
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(SPW_STAGE)
set placed [expr { $stage ni { 1_synth 2_floorplan stitched } }]
set clocked [expr { $placed && $stage ne "3_place" }]
set path_count [expr { [info exists ::env(SPW_PATH_COUNT)] ? $::env(SPW_PATH_COUNT) : 10 }]
load_design $stage.odb $stage.sdc

# Estimate wires from placement once cells have positions
if { $placed } {
  estimate_parasitics -placement
}
if { $stage eq "6_final" } {
  if { ![file exists $::env(RESULTS_DIR)/6_final.spef] } {
    puts "timing: no extracted parasitics in 6_final.spef"
    exit 1
  }
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set report_file $::env(REPORTS_DIR)/spw_timing_$stage.rpt
set report [open $report_file w]
puts "timing: $stage of $::env(DESIGN_NAME), report in $report_file"

# Find the launch pin, skipping the ideal clock in front of a register
proc launch_pin { pins } {
  set last [lindex $pins end]
  if { [llength $pins] > 1 && [sta::Pin_is_top_level_port $last] } {
    set clock_pin [lindex $pins end-1]
    if { [get_property $clock_pin is_register_clock] } {
      return $clock_pin
    }
  }
  return $last
}

# Count the cells between launch and capture, without the launching register
proc logic_depth { pins } {
  set depth 0
  foreach pin $pins {
    if { ![sta::Pin_is_top_level_port $pin] && [sta::Pin_is_driver $pin] } {
      incr depth
    }
  }
  if { [get_property [launch_pin $pins] is_register_clock] } {
    incr depth -1
  }
  return $depth
}

# Give the slack of the first of a sorted list of path ends
proc worst_slack { path_ends } {
  if { [llength $path_ends] == 0 } {
    return "none"
  }
  return [format %.1f [sta::time_sta_ui [[lindex $path_ends 0] slack]]]
}

# Write one line per path end, walking its pins from the endpoint back to the launch pin
proc report_paths { report check scene path_ends } {
  foreach path_end $path_ends {
    set pins [[$path_end path] pins]
    set start [get_full_name [launch_pin $pins]]
    set end [get_full_name [$path_end pin]]
    set slack [format %.1f [sta::time_sta_ui [$path_end slack]]]
    puts $report "path $check $scene slack $slack depth [logic_depth $pins] from $start to $end"
  }
}

# Time setup to data pins and outputs only before placement, because resets are not buffered
# and hold is not repaired until CTS
set endpoint_args {}
set delays { max min }
if { !$placed } {
  set endpoints [all_outputs]
  foreach pin [all_registers -data_pins] {
    if { [get_property $pin name] ni { RESETN SETN } } {
      lappend endpoints $pin
    }
  }
  set endpoint_args [list -to $endpoints]
  set delays { max }
}

foreach scene $::env(CORNERS) {
  foreach delay $delays {
    set path_ends [find_timing_paths -path_delay $delay -scenes $scene {*}$endpoint_args \
      -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
    set worst [worst_slack $path_ends]
    set check [expr { $delay eq "max" ? "setup" : "hold" }]
    puts $report "worst $check slack $scene $worst"
    puts "timing: worst $check slack at $scene is $worst ps"
    report_paths $report $check $scene $path_ends

    # Sum the negative slack of every failing endpoint. The query frees the path ends above.
    set total 0.0
    foreach path_end [find_timing_paths -path_delay $delay -scenes $scene {*}$endpoint_args \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      set total [expr { $total + [sta::time_sta_ui [$path_end slack]] }]
    }
    set total [format %.1f $total]
    puts $report "total $check slack $scene $total"
    puts "timing: total negative $check slack at $scene is $total ps"
  }
}

# Time reset release in the stitched design, whose reset net stitch.tcl has buffered
if { $stage eq "stitched" } {
  set async_pins [all_registers -async_pins]
  set flop_pins [dict create]
  foreach pin $async_pins {
    dict lappend flop_pins [get_full_name [get_cells -of_objects $pin]] $pin
  }
  puts $report "reset flops [dict size $flop_pins]"
  puts "timing: [dict size $flop_pins] flops with asynchronous set or reset"

  set timed [dict create]
  foreach scene $::env(CORNERS) {
    foreach {delay check} { max recovery min removal } {
      set path_ends [find_timing_paths -path_delay $delay -scenes $scene -to $async_pins \
        -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
      set worst [worst_slack $path_ends]
      puts $report "reset $check pins $scene [llength $path_ends]"
      puts $report "worst $check slack $scene $worst"
      puts "timing: worst $check slack at $scene is $worst ps over [llength $path_ends] pins"

      foreach path_end $path_ends {
        dict set timed [get_full_name [get_cells -of_objects [$path_end pin]]] 1
      }
      report_paths $report $check $scene [lrange $path_ends 0 [expr { $path_count - 1 }]]
    }
  }

  # List the flops that no reset path reaches, with the input port on their set or reset pin
  dict for {flop pins} $flop_pins {
    if { [dict exists $timed $flop] } {
      continue
    }
    set ports {}
    foreach pin $pins {
      foreach port [get_ports -quiet -of_objects [get_nets -of_objects $pin]] {
        lappend ports [get_full_name $port]
      }
    }
    puts $report "reset untimed $flop from [expr { [llength $ports] > 0 ? $ports : "no port" }]"
  }
}

# Count the signal nets with two or more pins that have no routed wire
if { $stage eq "6_final" } {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in { POWER GROUND } || [$net isSpecial] } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] eq "NULL" } {
      incr unrouted
    }
  }
  puts $report "unrouted nets $unrouted"
  puts "timing: $unrouted signal nets without a routed wire"
}

# Report the clock insertion delay range once the tree is built
if { $clocked } {
  foreach scene $::env(CORNERS) {
    sta::redirect_string_begin
    report_clock_latency -scenes $scene
    set latency [sta::redirect_string_end]
    if { [regexp {\n\s*([-0-9.]+)\s+([-0-9.]+) latency\n} $latency -> low high] } {
      puts $report "insertion $scene $low $high"
      puts "timing: clock insertion delay at $scene is $low to $high ps"
    }
  }
}

# Keep the full worst path of the slow corner, and the worst reset release paths when stitched
puts $report ""
close $report
report_checks -path_delay max -scenes WC {*}$endpoint_args -format full \
  -fields {fanout} >> $report_file
if { $stage eq "stitched" } {
  report_checks -path_delay max -scenes WC -to $async_pins -format full -fields {fanout} \
    >> $report_file
  report_checks -path_delay min -scenes BC -to $async_pins -format full -fields {fanout} \
    >> $report_file
}
