# Sourced before the timing repairs after clock tree synthesis and after global
# routing of a unit whose inputs feed macro or flop data pins directly. With the
# minimum input delay of 0 such a pin needs a chain of hold buffers, and the stock
# limit of the repair, a fifth of the unit's instances, stops it before those chains
# are built. The repair itself and its margin stay the flow's.
if {[info commands vy_repair_timing_stock] eq ""} {
  rename repair_timing_helper vy_repair_timing_stock
  proc repair_timing_helper {args} {
    vy_repair_timing_stock -max_buffer_percent 100 {*}$args
  }
}
