# the flow's hold repair stops at a share of the cells and leaves the rest of the violations
# (vgd_mem_port stopped at 4,146 buffers under the earlier port constraints), so the cap is lifted
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -hold -max_buffer_percent 100 -hold_margin $hold_margin
