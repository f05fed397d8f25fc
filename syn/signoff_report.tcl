# Sign-off figures of the routed design, read by pnr_report.py
set signoff_path $::env(REPORTS_DIR)/6_signoff.rpt
set signoff_file [open $signoff_path w]

# Setup and hold at each corner, on the extracted parasitics. Recovery and
# removal of rst_n count as setup and hold.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $signoff_file [format "timing %s %s worst %.2f total_negative %.2f" \
      $corner $check [sta::time_sta_ui $worst] [sta::time_sta_ui $total]]
  }
}

# Routing and antenna checks
puts $signoff_file "routed [design_is_routed]"
puts $signoff_file "antenna_nets [check_antennas]"

# Areas in um2, and cells by kind
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
proc rect_area { rect micron } {
  return [expr { double([$rect dx]) * [$rect dy] / ($micron * $micron) }]
}
set physical_masters [find_physical_only_masters]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($micron * $micron) }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [lsearch -exact $physical_masters [$master getName]] >= 0 } {
    incr physical
  } else {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
set core_area [rect_area [$block getCoreArea] $micron]
puts $signoff_file [format "die_area %.2f" [rect_area [$block getDieArea] $micron]]
puts $signoff_file [format "core_area %.2f" $core_area]
puts $signoff_file [format "cells %d area %.2f" $cells $cell_area]
puts $signoff_file [format "macros %d area %.2f" $macros $macro_area]
puts $signoff_file [format "physical_only %d" $physical]
puts $signoff_file [format "utilization %.1f" \
  [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]]
close $signoff_file

# Worst paths of each corner, for the known-issues list
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set fileId [open $signoff_path a]
    puts $fileId "paths $corner $check"
    close $fileId
    report_checks -path_delay $min_max -scenes $corner -format summary \
      -group_path_count 10 -no_line_splits >> $signoff_path
  }
}

# Setup from the input ports alone. Their delays count the fast corner's
# latency (smo.sdc), so at the slow corner they launch later than timed here
# by the difference of the two latencies below.
foreach corner $::env(CORNERS) {
  set fileId [open $signoff_path a]
  puts $fileId "paths $corner setup_from_inputs"
  close $fileId
  report_checks -path_delay max -from [all_inputs] -scenes $corner -format summary \
    -group_path_count 1 -no_line_splits >> $signoff_path
}

# Latency of the routed tree at the registers
source [file join [file dirname [info script]] clock_latency.tcl]
write_clock_latency $::env(REPORTS_DIR)/6_clock_latency.rpt
