# The SDC leaves rst_n untimed while its net is one unbuffered fanout tree.
# Placement has buffered it by now, so recovery and removal are timed from
# here on and the later repairs see them.
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] > 0 } {
  unset_path_exceptions -from $reset_ports
}
