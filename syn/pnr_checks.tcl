set report $::env(REPORTS_DIR)/6_signoff.rpt
set file [open $report w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# cells without fill, tap and decap
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  if {[string match "DECAP*" [$master getName]] || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $file [format "cells %d %.1f %.1f" $cells $area $core_area]

# signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $file "unrouted_net [$net getName]"
  }
}
puts $file "nets $nets $unrouted"

# ports, and whether the unit has the block reset
puts $file "ports [llength [all_inputs -no_clocks]] [llength [all_outputs]] [llength [get_ports -quiet rst_n]]"

# timing set-up, one line per warning of a port without a delay or an endpoint without a clock
sta::redirect_string_begin
check_setup -no_input_delay -no_output_delay -unconstrained_endpoints -multiple_clock -no_clock \
  -loops -generated_clocks
set warnings [sta::redirect_string_end]
foreach line [split $warnings "\n"] {
  if {[string trim $line] ne ""} {
    puts $file "setup_warning [string trim $line]"
  }
}

# clock period the layout was timed at
foreach clock [all_clocks] {
  puts $file [format "clock %s %.1f" [get_property $clock name] [sta::time_sta_ui [$clock period]]]
}

# worst setup and hold slack per corner, and of the reset recovery and removal checks alone
set reset_pins [get_pins -quiet -hierarchical -filter "name == RESETN || name == SETN"]
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts $file [format "corner %s setup %.3f hold %.3f" $corner $setup $hold]
  foreach check {max min} {
    set slack none
    if {[llength $reset_pins] > 0} {
      set ends [find_timing_paths -path_delay $check -to $reset_pins -corner $corner -sort_by_slack]
      if {[llength $ends] > 0} {
        set slack [format "%.3f" [sta::time_sta_ui [[lindex $ends 0] slack]]]
      }
    }
    puts $file "reset $corner $check [llength $reset_pins] $slack"
  }
}
puts $file "end_of_report"
close $file
