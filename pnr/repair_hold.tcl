# hold repair in the flow stops at a fifth of the instances, which is short
# for a small unit whose outputs all need padding at the fast corner
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
