# Hold repair buffer limit

# Raise the cap on buffers that repair_timing may add, which is 20% of the instances by default.
# A unit is timed against a 20 ps minimum input delay from the ideal clock while its flops see the
# propagated tree, so a block whose flops mostly load input ports needs several hold buffers per
# flop, more than the default allows.
rename repair_timing_helper spw_repair_timing_helper
proc repair_timing_helper { args } {
  spw_repair_timing_helper {*}$args -max_buffer_percent $::env(SPW_MAX_BUFFER_PERCENT)
}
