set report $::env(REPORTS_DIR)/synth_paths.rpt
set file [open $report w]
puts $file "worst_slack [sta::worst_slack -max]"
puts $file "total_negative_slack [sta::total_negative_slack -max]"

# cells and footprint area per instance of the top, generate indices merged, cells of the top itself under top
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set unit_cells {}
array set unit_area {}
foreach inst [$block getInsts] {
  set parts [split [$inst getName] "./"]
  if {[llength $parts] > 1} {
    regsub {\\?\[.*$} [lindex $parts 0] "" unit
  } else {
    set unit top
  }
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + $area}]
}
foreach unit [lsort [array names unit_cells]] {
  puts $file [format "unit_area %s %d %.1f" $unit $unit_cells($unit) $unit_area($unit)]
}
close $file

# worst setup paths ending in each unit, the listed units of the block or every instance of a unit top
set units {}
if {[info exists ::env(ALS_UNITS)]} {
  set units $::env(ALS_UNITS)
}
if {[llength $units] == 0} {
  set units [lsearch -all -inline -not -exact [lsort [array names unit_cells]] top]
}
foreach unit $units {
  set cells [get_cells -quiet "$unit/*"]
  if {[llength $cells] == 0} {
    set cells [get_cells -quiet "$unit.*"]
  }
  if {[llength $cells] == 0} {
    set cells [get_cells -quiet "$unit*"]
  }
  set file [open $report a]
  puts $file "unit_paths $unit [llength $cells]"
  close $file
  if {[llength $cells] > 0} {
    report_checks -path_delay max -to $cells -group_path_count 3 -endpoint_path_count 1 >> $report
  }
}
set file [open $report a]
puts $file "unit_paths all"
close $file
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 >> $report
set file [open $report a]
puts $file "end_of_report"
close $file
