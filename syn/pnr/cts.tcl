source [file join [file dirname [info script]] repair.tcl]

# RESET RECOVERY AND REMOVAL
# Placement has buffered rst_n by now, so the false path that the SDC puts on
# it for synthesis and placement is removed and its checks are timed.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
  puts "rst_n: false path removed, recovery and removal timed"
}

# CTS LEGALIZATION WINDOW
# The legalization inside CTS calls detailed_placement without arguments, and
# in pfc_dec_core it left clock buffers without a site in the pockets between
# macro halos. It is given the same window as placement (DETAIL_PLACEMENT_ARGS).
if {[llength [info procs ::detailed_placement_stock]] == 0 &&
    [info exists ::env(DETAIL_PLACEMENT_ARGS)]} {
  rename ::detailed_placement ::detailed_placement_stock
  proc ::detailed_placement {args} {
    if {[llength $args] == 0} {
      set args $::env(DETAIL_PLACEMENT_ARGS)
    }
    ::detailed_placement_stock {*}$args
  }
}
