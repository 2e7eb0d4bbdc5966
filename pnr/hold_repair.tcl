# the flow's hold repair stops at a share of the cells and leaves the rest of the violations
# (vgd_mem_port stopped at 4,146 buffers under the earlier port constraints), so the cap is lifted
repair_timing -hold -max_buffer_percent 100
