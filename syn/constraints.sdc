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

# Port budgets on the core clock: 40 % of the period outside the block at most, 30 ps hold
set_input_delay -clock clk -max 667 [all_inputs -no_clocks]
set_input_delay -clock clk -min 30 [all_inputs -no_clocks]
set_output_delay -clock clk -max 667 [all_outputs]
set_output_delay -clock clk -min -30 [all_outputs]

# Port budgets on the panel clock replace the core-clock ones on the panel ports
if {[llength [get_ports -quiet panel_clk]] > 0} {
  set panel_inputs [get_ports vout_tready]
  set panel_outputs [get_ports {vout_tdata* vout_tuser vout_tlast vout_tvalid}]
  set_input_delay -clock panel_clk -max 674 $panel_inputs
  set_input_delay -clock panel_clk -min 30 $panel_inputs
  set_output_delay -clock panel_clk -max 674 $panel_outputs
  set_output_delay -clock panel_clk -min -30 $panel_outputs
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
