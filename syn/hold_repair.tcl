# Hold repair settings

# Raise the cap on buffers that repair_timing may add, which is 20% of the instances by default.
# A block whose flops mostly load input ports or drive output ports needs a hold buffer or more on
# nearly every one of those paths, because the 20 ps minimum port delay less the skew between units
# is below the 50 ps clock uncertainty.
rename repair_timing_helper spw_repair_timing_helper
proc repair_timing_helper { args } {
  # Let repair use the hold buffers named in SPW_HOLD_BUFFERS. The platform's dont-use list drops
  # them together with every other xp cell, which leaves BUFx2 at about 10 ps per buffer.
  if { [info exists ::env(SPW_HOLD_BUFFERS)] } {
    foreach pattern $::env(SPW_HOLD_BUFFERS) {
      unset_dont_use [get_lib_cells */$pattern]
    }
  }

  spw_repair_timing_helper {*}$args -max_buffer_percent $::env(SPW_MAX_BUFFER_PERCENT)
}
