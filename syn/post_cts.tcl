# Hold repair once more, then the latency report of the finished tree
source [file join [file dirname [info script]] hold_first.tcl]
source [file join [file dirname [info script]] clock_latency.tcl]
write_clock_latency $::env(REPORTS_DIR)/4_clock_latency.rpt
