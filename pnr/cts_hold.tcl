# Hold repair after the clock tree

# Repair hold past the flow's buffer limit. The input ports of a unit carry a
# minimum delay of 30 ps, while the clock tree reaches the registers 70 ps to
# 270 ps later, so most input paths need delay buffers.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100
detailed_placement
check_placement
