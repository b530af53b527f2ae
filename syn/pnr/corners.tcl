# ROUTED TIMING BY CORNER
# Run by the flow after its final report, with the routed parasitics loaded.
# syn/pnr/report.py reads this file.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner] 0]
    if {$path eq ""} {
      puts $report "$corner $check no path"
    } else {
      puts $report "$corner $check slack [format %.1f [get_property $path slack]]"
    }
  }
}

# Recovery and removal on rst_n
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  foreach {check delay} {recovery max removal min} {
    set path [lindex [find_timing_paths -from $reset_port -path_delay $delay -corner WC] 0]
    if {$path ne ""} {
      puts $report "rst_n $check slack [format %.1f [get_property $path slack]]"
    }
  }
}

# Cells and nets
set block [ord::get_db_block]
set macros 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  }
}
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "macros $macros"
puts $report "standard cells $cells"
puts $report "unrouted nets $unrouted"
close $report
