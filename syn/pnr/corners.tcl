# ROUTED TIMING BY CORNER
# Run by the flow after its final report, with the routed parasitics loaded.
# syn/pnr/report.py reads this file.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# The paths of every group are sorted together, so that the first is the
# worst of the block. The data paths (group clk) and the recovery and
# removal checks of rst_n (group asynchronous) are also given apart.
proc worst_slack {args} {
  set path [lindex [find_timing_paths {*}$args -sort_by_slack -group_path_count 1] 0]
  if {$path eq ""} {
    return "no path"
  }
  # Rounded down, so that a slack just below zero never prints as -0.0
  set slack [expr {floor([get_property $path slack] * 10.0) / 10.0}]
  return "slack [format %.1f $slack]"
}

foreach corner {WC BC} {
  foreach {check delay reset_check} {setup max recovery hold min removal} {
    puts $report "$corner $check [worst_slack -path_delay $delay -corner $corner]"
    puts $report "$corner $check data [worst_slack -path_delay $delay -corner $corner -path_group clk]"
    puts $report "$corner $reset_check [worst_slack -path_delay $delay -corner $corner -path_group asynchronous]"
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
