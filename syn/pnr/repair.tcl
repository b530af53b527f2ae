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

# LEGALIZATION WINDOW
# The legalizations inside CTS and global route call detailed_placement
# without arguments. In pfc_dec_core they left buffers of the resizer
# without a site in the pockets between macro halos, so both get the
# window of placement.
if {![info exists ::env(PFC_LEGALIZE_ARGS)]} {
  error "PFC_LEGALIZE_ARGS is not set (see syn/config.mk)"
}
if {[llength [info procs ::detailed_placement_stock]] == 0} {
  rename ::detailed_placement ::detailed_placement_stock
  proc ::detailed_placement {args} {
    if {[llength $args] == 0} {
      set args $::env(PFC_LEGALIZE_ARGS)
    }
    ::detailed_placement_stock {*}$args
  }
  puts "detailed_placement: legalization window $::env(PFC_LEGALIZE_ARGS)"
}
