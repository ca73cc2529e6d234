# Clock insertion delay of the unit's own tree

# The flow clears SDC_FILE before the clock tree step, so the constraints are
# found beside this script
set ::unit_sdc_file [file normalize [file join [file dirname [info script]] .. syn constraints.sdc]]

# Find the earliest rising clock edge at the registers and macros of a clock,
# over both corners
proc earliest_clock_arrival {clock_name} {
  set earliest ""
  foreach pin [all_registers -clock $clock_name -clock_pins] {
    set arrival [get_property $pin arrival_min_rise]
    if {[string is double -strict $arrival] && ($earliest eq "" || $arrival < $earliest)} {
      set earliest $arrival
    }
  }
  return $earliest
}

# Read the constraints again with the insertion delay of each clock, which sets
# the minimum port delays
proc apply_clock_insertion {} {
  set_propagated_clock [all_clocks]
  foreach clock [all_clocks] {
    set clock_name [get_full_name $clock]
    set arrival [earliest_clock_arrival $clock_name]

    # A unit without registers on the clock has no tree of its own, and an
    # insertion delay would cancel between its input and output ports
    if {$arrival eq ""} {
      if {[llength [all_registers -clock $clock_name]] > 0} {
        error "clock insertion: no clock arrival at the registers of $clock_name"
      }
      set arrival 0
    }
    set ::clock_insertion($clock_name) [format %.1f $arrival]
    puts "clock insertion: $clock_name $::clock_insertion($clock_name) ps"
  }
  read_sdc $::unit_sdc_file
  set_propagated_clock [all_clocks]
}
