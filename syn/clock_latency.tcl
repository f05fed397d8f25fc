# Clock latency at the unit's registers at each corner, for the port
# delays of smo.sdc. Macros are left out because their clock pins sit
# early on the tree to make up for the latency inside them.
proc write_clock_latency { path } {
  set clock_pins {}
  foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock"] {
    set master [[sta::sta_to_db_inst [get_property $pin instance]] getMaster]
    if { ![$master isBlock] } {
      lappend clock_pins $pin
    }
  }
  set scratch $path.arrivals
  set report [open $path w]
  puts $report "registers [llength $clock_pins]"

  # One line of report_arrival per pin and edge: (clk ^) r EARLY:LATE f ...
  foreach corner $::env(CORNERS) {
    file delete $scratch
    foreach pin $clock_pins {
      report_arrival -scene $corner $pin >> $scratch
    }
    set count 0
    set sum 0.0
    set lowest 1e30
    set highest -1e30
    set arrivals [open $scratch]
    foreach line [split [read $arrivals] "\n"] {
      if { ![regexp {^\(\S+ \^\) r (-?[\d.]+):(-?[\d.]+)} $line -> early late] } {
        continue
      }
      incr count
      set sum [expr { $sum + ($early + $late) / 2.0 }]
      set lowest [expr { min($lowest, $early) }]
      set highest [expr { max($highest, $late) }]
    }
    close $arrivals
    if { $count != [llength $clock_pins] } {
      error "clock_latency.tcl: read $count arrivals at $corner for [llength $clock_pins] registers"
    }
    puts $report [format "latency %s mean %.1f earliest %.1f latest %.1f" \
      $corner [expr { $sum / $count }] $lowest $highest]
  }
  file delete $scratch
  close $report
}
