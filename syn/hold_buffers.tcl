# Hold repair of clock-tree synthesis and global routing with a higher buffer limit.
# A piece takes its inputs at the clock's arrival with no clock-to-output time, so every
# short path from an input port and every port-to-port feedthrough needs hold buffers. On
# pieces with many ports for their size this stopped the flow at the resizer's default
# limit of 20% of the instances (RSZ-0060). HOLD_BUFFER_PERCENT sets the limit.
rename repair_timing_helper repair_timing_helper_default

proc repair_timing_helper { args } {
  repair_timing_helper_default {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
