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

  # Bound every path between the clocks to one period of the faster clock, without the clock
  # latencies (the datapath-only form of the timer). The paths are the Gray pointers, the FIFO's
  # reset handshake, the underrun Gray count, the resets into the other clock's synchronizers
  # and the FIFO read data mem[rd_bin]. The bits of a Gray word must reach their synchronizer
  # within a period of each other, and the read data must settle before the pointer that
  # announces it has crossed, which takes two panel clock edges. The clocks are not related, so
  # these paths get no hold check. No clock groups are set, because they would cut these bounds.
  set crossing_bound 1667
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks panel_clk] $crossing_bound
  set_max_delay -ignore_clock_latency -from [get_clocks panel_clk] -to [get_clocks clk] $crossing_bound
  set_false_path -hold -from [get_clocks clk] -to [get_clocks panel_clk]
  set_false_path -hold -from [get_clocks panel_clk] -to [get_clocks clk]
}

# Reset inputs
# At the top, rst_n and por_n enter only synchronizers on clk and panel_rst_n only one on
# panel_clk, so those paths are not timed. A unit laid out alone gets the synchronized resets of
# the top on these ports, and their reset trees are timed at the top. A reset input that reaches
# registers of the other clock is a crossing and keeps the bound above. panel_rst_n is timed on
# panel_clk, below.
set_false_path -from [get_ports -quiet {rst_n por_n}] -to [get_clocks clk]
if {[llength [get_ports -quiet panel_clk]] > 0} {
  set_false_path -from [get_ports -quiet panel_rst_n] -to [get_clocks panel_clk]
}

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
  set panel_inputs [get_ports -quiet {vout_tready panel_rst_n}]
  set panel_outputs [get_ports {vout_tdata* vout_tuser vout_tlast vout_tvalid}]
  set_input_delay -clock panel_clk -max 674 $panel_inputs
  set_input_delay -clock panel_clk -min [expr {30 + $::clock_insertion(panel_clk)}] $panel_inputs
  set_output_delay -clock panel_clk -max 674 $panel_outputs
  set_output_delay -clock panel_clk -min [expr {-30 - $::clock_insertion(panel_clk)}] $panel_outputs
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
