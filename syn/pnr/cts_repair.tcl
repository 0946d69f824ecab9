# Repairs after the clock tree

# Set the port budgets on the built tree before any repair
source [file join [file dirname [info script]] port_budget.tcl]
set_port_budgets

# Repair setup and hold as the flow does
repair_timing_helper
detailed_placement

# Pad the hold paths left over by the flow's repair, which stops at a buffer
# count of 20 % of the cells. Large units with many short input paths can
# need more.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
