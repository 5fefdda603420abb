# The port clock takes the tree's latest latency at both corners, so at the fast corner nearly
# every output and RAM path needs padding. The flow's own repair stops at a buffer count of a
# fifth of the cells and leaves hold failing, so hold is repaired once more here with three times
# that room.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement
