# hold repair in the flow stops at a fifth of the instances, which is short
# for a small unit whose outputs all need padding at the fast corner
set hold_args [list -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60]
if {[info exists ::env(HOLD_REPAIR_SETUP_MARGIN)]} {
  lappend hold_args -setup_margin $::env(HOLD_REPAIR_SETUP_MARGIN)
}
repair_timing {*}$hold_args
detailed_placement
check_placement
