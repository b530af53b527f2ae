source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Units are named by the first UNIT_DEPTH instances of a cell's path. The
# layout top wraps pfc_top in u_top, which is dropped first.
set unit_depth [expr {[info exists ::env(UNIT_DEPTH)] ? $::env(UNIT_DEPTH) : 3}]
set path_limit [expr {[info exists ::env(PATH_LIMIT)] ? $::env(PATH_LIMIT) : 20000}]
# SLACK_MAX above 0 also lists endpoints that pass by less, so that a design
# with no failing path still shows its worst path by unit.
set slack_max [expr {[info exists ::env(SLACK_MAX)] ? $::env(SLACK_MAX) : 0}]

proc unit_of {pin} {
  set parts [split [string map {. /} [get_full_name $pin]] /]
  set parts [lrange $parts 0 end-2]
  if {[lindex $parts 0] eq "u_top"} {
    set parts [lrange $parts 1 end]
  }
  set kept {}
  foreach part $parts {
    if {[string match {u_*} $part] || [string match {g_*} $part]} {
      lappend kept [regsub {\[\d+\]$} $part {}]
    }
  }
  if {[llength $kept] == 0} {
    return top
  }
  return [join [lrange $kept 0 [expr {$::unit_depth - 1}]] /]
}

# ENDPOINTS BELOW SLACK_MAX
# One path per endpoint, worst first. Startpoints that match EXCLUDE_START
# are left out, so that the families behind a known one can be seen.
set from_args {}
if {[info exists ::env(EXCLUDE_START)] && $::env(EXCLUDE_START) ne ""} {
  set starts [all_registers -clock_pins]
  set excluded {}
  foreach pattern $::env(EXCLUDE_START) {
    foreach pin [get_pins -quiet -hierarchical $pattern] {
      dict set excluded [get_full_name $pin] 1
    }
  }
  set kept {}
  foreach pin $starts {
    if {![dict exists $excluded [get_full_name $pin]]} {
      lappend kept $pin
    }
  }
  puts "startpoints left out: [dict size $excluded] pins matching $::env(EXCLUDE_START)"
  set from_args [list -from [concat $kept [all_inputs -no_clocks]]]
}

# Paths through the cells that match MASK_THROUGH are masked for this
# report only, for the same reason.
if {[info exists ::env(MASK_THROUGH)] && $::env(MASK_THROUGH) ne ""} {
  foreach pattern $::env(MASK_THROUGH) {
    set pins [get_pins -quiet -of_objects [get_cells -quiet $pattern] -filter "direction == output"]
    puts "paths masked through [llength $pins] cell outputs matching $pattern"
    if {[llength $pins] > 0} {
      set_false_path -through $pins
    }
  }
}

set paths [find_timing_paths -path_delay max -corner WC -slack_max $slack_max {*}$from_args \
  -group_path_count $path_limit -endpoint_path_count 1]
puts "setup endpoints at WC below $slack_max ps: [llength $paths] (limit $path_limit)"

# GROUPING
# A family is keyed by the units of its start and end. The first path of a
# family is its worst and is printed with the units it passes.
set families [dict create]
foreach path $paths {
  set slack [get_property $path slack]
  set start_pin [get_property $path startpoint]
  set end_pin [get_property $path endpoint]
  set via {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_property $point pin]]
    if {[lindex $via end] ne $unit} {
      lappend via $unit
    }
  }
  set key "[unit_of $start_pin] -> [unit_of $end_pin]"
  if {![dict exists $families $key]} {
    dict set families $key [list 0 $slack 0.0 [get_full_name $start_pin] \
      [get_full_name $end_pin] [join $via " > "]]
  }
  lassign [dict get $families $key] count worst total first_start first_end first_via
  dict set families $key [list [expr {$count + 1}] $worst [expr {$total + $slack}] \
    $first_start $first_end $first_via]
}

# FAMILIES
puts [format "%-8s %10s %12s  %s" endpoints worst tns "start unit -> end unit"]
foreach key [dict keys $families] {
  lassign [dict get $families $key] count worst total
  puts [format "%-8d %10.1f %12.1f  %s" $count $worst $total $key]
}
foreach key [dict keys $families] {
  lassign [dict get $families $key] count worst total first_start first_end first_via
  puts "\n$key"
  puts "  worst from $first_start"
  puts "  to $first_end"
  puts "  through $first_via"
}
