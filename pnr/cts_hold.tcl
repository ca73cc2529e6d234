# Port budgets and timing repair after the clock tree

source [file join [file dirname [info script]] clock_insertion.tcl]

# Time the ports from the unit's own tree
estimate_parasitics -placement
apply_clock_insertion
estimate_parasitics -placement

# Repair setup and hold as the flow does, then hold again past the flow's
# buffer limit, which stops hold repair short of zero on some units
repair_timing_helper
if {[worst_slack -min] < $::env(HOLD_SLACK_MARGIN)} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
}
detailed_placement
check_placement
