# Paths of smo_top that are timed on their own, sourced by synth.tcl

if {![info exists paths_groups]} {
  set paths_groups {
    {ssor_to_array u_ssor.* u_cmac.*}
    {ssor_to_tile u_ssor.* u_tile.*}
    {ssor_to_seq u_ssor.* u_seq.*}
    {seq_to_tile u_seq.* u_tile.*}
    {seq_norm_sums * u_seq.u_eng.g_prec.u_prec.norm_q*}
  }
}
set paths_file $out_dir/paths.txt

set handle [open $paths_file w]
close $handle
foreach group $paths_groups {
  lassign $group name from to
  set handle [open $paths_file a]
  puts $handle "## $name: from $from to $to"
  close $handle
  set to_cells [get_cells -quiet $to]
  set from_cells [expr {$from eq "*" ? {} : [get_cells -quiet $from]}]
  if {[llength $to_cells] == 0 || ($from ne "*" && [llength $from_cells] == 0)} {
    set handle [open $paths_file a]
    puts $handle "no cells match\n"
    close $handle
  } elseif {$from eq "*"} {
    report_checks -path_count 3 -to $to_cells >> $paths_file
  } else {
    report_checks -path_count 3 -from $from_cells -to $to_cells >> $paths_file
  }
}
