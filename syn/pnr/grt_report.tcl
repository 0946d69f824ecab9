# Timing after the repairs of global routing

# Set the port budgets on the extracted tree
source [file join [file dirname [info script]] port_budget.tcl]
set_port_budgets

# Write the worst endpoints of each corner on global route parasitics, to
# set beside the sign-off figures of the routed layout
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 50 \
      -endpoint_path_count 1 -format end -digits 2 \
      > $::env(REPORTS_DIR)/5_grt_${corner}_${check}.rpt
  }
}

source [file join [file dirname [info script]] ram_paths.tcl]
report_ram_data_paths $::env(REPORTS_DIR)/5_grt_ram_data
