# Hold repair after the clock tree

# Repair hold past the flow's buffer limit. The input ports of a unit carry a
# minimum delay of 30 ps against a clock tree of about 80 ps, so most inputs
# need delay, which the default limit of the flow cuts short.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100
detailed_placement
check_placement
