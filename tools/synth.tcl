# Synthesis of one top, called by synth_cmd in tools.mk

lassign $argv top file_list sdc out_dir libs dont_use params reset threads

foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use -quiet $dont_use
}

# Plain file lists only: one path a line, +incdir+ allowed
set files {}
set includes {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [lrange [split $line "+"] 2 end] {
      if {$dir ne ""} {
        lappend includes -include $dir
      }
    }
    continue
  }
  if {[string match "-*" $line]} {
    error "synth.tcl: $file_list holds '$line', which this script does not take"
  }
  lappend files $line
}
close $list_file

set rtl_options [list -top $top {*}$includes]
foreach param $params {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}$files

set_reset_inputs $reset
set_design_rules -same_polarity

# No retiming: every register stays where the RTL puts it, so that the
# netlist and its layout can be proved equal to the RTL register by register.
# The free policy is the default; naming it makes write_hints record merged
# and removed registers for the equivalence check.
set_register_policy free

set_thread_count $threads
read_sdc $sdc

synthesize -stages $out_dir/stages

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 20 > $out_dir/timing.txt
write_hints $out_dir/hints
write_netlist $out_dir/netlist.v

# Paths that cross units, timed on their own
if {$top eq "smo_top"} {
  source [file join [file dirname [info script]] paths.tcl]
}

# Worst paths at the ports, at the period of the constraints: input to
# output (one cycle through the unit), from inputs and to outputs
set ports_file $out_dir/ports.txt
set port_inputs [get_ports -quiet [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports $reset]]]
set port_groups [list \
  through [list -from $port_inputs -to [all_outputs]] \
  from_inputs [list -from $port_inputs] \
  to_outputs [list -to [all_outputs]]]
set handle [open $ports_file w]
close $handle
foreach {name selection} $port_groups {
  set handle [open $ports_file a]
  puts $handle "## $name endpoints"
  close $handle
  report_checks -as_given {*}$selection -path_count 100000 -format end >> $ports_file
  set handle [open $ports_file a]
  puts $handle "## $name paths"
  close $handle
  report_checks -as_given {*}$selection -path_count 10 >> $ports_file
}

# Every input bus with a path through to an output, and its worst one
set buses {}
foreach port $port_inputs {
  set bus [regsub {\[[0-9]+\]$} [get_name $port] {}]
  if {[lsearch -exact $buses $bus] < 0} {
    lappend buses $bus
  }
}
set handle [open $ports_file a]
puts $handle "## through by input"
close $handle
foreach bus $buses {
  report_checks -as_given -from [get_ports $bus] -to [all_outputs] -path_count 1 -format end >> $ports_file
}
