# Aude-MVS timing constraints, units of the ASAP7 libraries (ps)

# Core clock, 600 MHz
create_clock -name clk -period 1667 [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# Panel clock, 594 MHz, inline build only
if {[llength [get_ports -quiet panel_clk]] > 0} {
  create_clock -name panel_clk -period 1684 [get_ports panel_clk]
  set_clock_uncertainty 60 [get_clocks panel_clk]
  set_clock_transition 20 [get_clocks panel_clk]
  # The two clocks meet only in the asynchronous FIFO, whose Gray pointers pass through synchronizers
  set_clock_groups -asynchronous -group {clk} -group {panel_clk}
}

# Resets are asserted asynchronously and released through synchronizers inside the block
set reset_ports [get_ports -quiet {rst_n por_n panel_rst_n}]
set_false_path -from $reset_ports

# Clock insertion delay of the registers on the other side of the ports
# A unit laid out alone shares its clock tree with the registers that drive its
# inputs and take its outputs, so its minimum port delays count from the clock
# at those registers, not from the ideal edge. The layout sets
# clock_insertion(<clock>) to the earliest arrival of the unit's own tree at
# its registers, over both corners, once the tree is built (pnr/cts_hold.tcl).
# That is the safe side for inputs. At an output it assumes that the register
# taking the data is clocked no later than the unit's earliest register.
# Synthesis and the layout before the clock tree use ideal clocks, where it is
# zero. The maximum delays are counted from the ideal edge.
foreach clock_name {clk panel_clk} {
  if {![info exists ::clock_insertion($clock_name)]} {
    set ::clock_insertion($clock_name) 0
  }
}

# Port budgets on the core clock: 40 % of the period outside the block at most, 30 ps hold
set_input_delay -clock clk -max 667 [all_inputs -no_clocks]
set_input_delay -clock clk -min [expr {30 + $::clock_insertion(clk)}] [all_inputs -no_clocks]
set_output_delay -clock clk -max 667 [all_outputs]
set_output_delay -clock clk -min [expr {-30 - $::clock_insertion(clk)}] [all_outputs]

# Port budgets on the panel clock replace the core-clock ones on the panel ports
if {[llength [get_ports -quiet panel_clk]] > 0} {
  set panel_inputs [get_ports vout_tready]
  set panel_outputs [get_ports {vout_tdata* vout_tuser vout_tlast vout_tvalid}]
  set_input_delay -clock panel_clk -max 674 $panel_inputs
  set_input_delay -clock panel_clk -min [expr {30 + $::clock_insertion(panel_clk)}] $panel_inputs
  set_output_delay -clock panel_clk -max 674 $panel_outputs
  set_output_delay -clock panel_clk -min [expr {-30 - $::clock_insertion(panel_clk)}] $panel_outputs
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
