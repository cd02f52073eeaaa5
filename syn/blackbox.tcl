# Units as black boxes in the top

# Empty the units after elaboration and give them the module names of their own runs, because
# slang cannot black-box a module with type parameters (spw_lsu)
set units [split $::env(SPW_BLACKBOX_UNITS)]
set modules [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]

foreach unit $units {
  set named 0
  foreach module $modules {
    if { [string first "$unit\$$::env(DESIGN_NAME)." $module] != 0 } {
      continue
    }

    # Empty the module and point every instance at the unit name
    blackbox =$module
    chtype -map $module $unit
    if { $named } {
      delete =$module
    } else {
      yosys rename $module $unit
      set named 1
    }
    puts "blackbox: $module is now $unit"
  }
}

# Drop the modules inside the units
hierarchy -top $::env(DESIGN_NAME)
