# Timing of a routed unit again, on its final database and parasitics,
# against the constraints in SDC_FILE
source $::env(SCRIPTS_DIR)/load.tcl

# Design and libraries of both corners, as the flow loads them
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
log_cmd read_db {*}[hier_options] $::env(RESULTS_DIR)/6_final.odb

# Constraints as the routed stages hold them: the clock propagated, and
# rst_n timed as from clock tree synthesis on
log_cmd read_sdc $::env(SDC_FILE)
if { [file exists $::env(PLATFORM_DIR)/derate.tcl] } {
  log_cmd source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
if { [env_var_equals LIB_MODEL CCS] } {
  set_delay_calculator prima
}
set_propagated_clock [all_clocks]
source [file join [file dirname [info script]] time_reset.tcl]

# The flow extracts one SPEF and reads it for every corner
log_cmd read_spef $::env(RESULTS_DIR)/6_final.spef

# Worst hold path to an output at the fast corner, to show which minimum
# output delay was read
report_checks -path_delay min -to [all_outputs] -scenes BC -format full \
  > $::env(REPORTS_DIR)/6_sta_probe.rpt

source [file join [file dirname [info script]] signoff_report.tcl]
