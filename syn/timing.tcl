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
# The ends of the worst path are printed instead of a register-to-register
# search, because a -from and -to over every register took more than 12 GB
# on the default build.
set worst_path [lindex [find_timing_paths -path_delay max -corner WC] 0]
puts "worst path from [get_full_name [get_property $worst_path startpoint]]"
puts "worst path to [get_full_name [get_property $worst_path endpoint]]"

# WORST ENDPOINTS
report_checks -path_delay max -corner WC -group_path_count 30 -endpoint_path_count 1 -format end -digits 1

# WORST PATHS
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 1
