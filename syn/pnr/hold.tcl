# Hold repair after the clock tree

# Pad the hold paths left over by the flow's repair, which stops at a buffer
# count of 20 % of the cells. Units whose inputs all arrive 50 ps after the
# clock edge, ahead of a clock tree of over 100 ps, need more.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
