source [file join [file dirname [info script]] repair.tcl]

# RESET RECOVERY AND REMOVAL
# Placement has buffered rst_n by now, so the false path that the SDC puts on
# it for synthesis and placement is removed and its checks are timed.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
  puts "rst_n: false path removed, recovery and removal timed"
}
