# Hold at the fast corner, with the clock uncertainty of the constraints, needs a buffer or
# two on most short paths between registers, which is more than the flow's own repair
# after the clock tree may add. The repair runs again here with a larger share allowed.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(BDC_HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
