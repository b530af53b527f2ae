# HOLD REPAIR BUFFER LIMIT
# The resizer stops once its buffers reach 20% of the instances. Every
# macro data pin needs hold buffers at BC (fakeregfile hold is 50 ps), and
# a block that is mostly macros, such as pfc_time, needs more than that.
# The limit is therefore lifted for the repairs after CTS and global route.
if {[llength [info procs ::repair_timing_helper_stock]] == 0} {
  rename ::repair_timing_helper ::repair_timing_helper_stock
  proc ::repair_timing_helper {args} {
    ::repair_timing_helper_stock {*}$args -max_buffer_percent 100
  }
}
