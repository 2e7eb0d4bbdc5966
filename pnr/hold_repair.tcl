# the wide input ports of a unit meet a propagated clock of about 200 ps with a 50 ps minimum
# input delay, which takes more hold buffers than the share that the flow's repair allows
repair_timing -hold -max_buffer_percent 100
