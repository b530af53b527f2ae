source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# SUMMARY
puts "top $::env(DESIGN_NAME), corners WC and BC, no wire parasitics"
report_design_area
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -max -digits 1
foreach {corner delay} {WC max BC min} {
  set path [lindex [find_timing_paths -path_delay $delay -corner $corner] 0]
  puts "$corner $delay slack [format %.1f [get_property $path slack]]"
}
set reg_paths [find_timing_paths -path_delay max -from [all_registers] -to [all_registers]]
if {[llength $reg_paths] > 0} {
  puts "register to register slack [format %.1f [get_property [lindex $reg_paths 0] slack]]"
}

# WORST ENDPOINTS
report_checks -path_delay max -corner WC -group_path_count 30 -endpoint_path_count 1 -format end -digits 1

# WORST PATHS
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 1

# REGISTER TO REGISTER
report_checks -path_delay max -corner WC -from [all_registers] -to [all_registers] \
  -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 1
