# Slow-corner synthesis of one build
# gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR THREADS LIBERTY...

lassign $argv top file_list out_dir threads
set libraries [lrange $argv 4 end]

proc say {text} {
  puts "synth: $text"
}

# Read the cells, standard cells first for their time unit
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# Read the build's file list
set includes {}
set defines {}
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
    continue
  }
  if {[regexp {^\+incdir\+(.*)$} $word -> folder]} {
    lappend includes -include $folder
  } elseif {[regexp {^\+define\+(.*)$} $word -> macro]} {
    lappend defines -define $macro
  } else {
    lappend sources $word
  }
}
close $handle

# Override the top's parameters for a reduced layout, given as NAME=VALUE words
set parameters {}
if {[info exists ::env(SYN_PARAMETERS)]} {
  foreach word $::env(SYN_PARAMETERS) {
    if {![regexp {^[A-Za-z_][A-Za-z0-9_]*=[0-9]+$} $word]} {
      error "synth: parameter override not understood: $word"
    }
    lappend parameters -parameter $word
  }
}
# Keep the named submodules as black boxes, each named by its parameters
set boxes {}
if {[info exists ::env(SYN_BOXES)] && [string trim $::env(SYN_BOXES)] ne ""} {
  foreach module $::env(SYN_BOXES) {
    lappend boxes -blackbox $module
  }
  lappend boxes -boxes_by_parameters
}
say "$top: [llength $sources] sources, [llength $libraries] libraries"
if {[llength $parameters] > 0} {
  say "$top: parameters $::env(SYN_PARAMETERS)"
}
read_rtl -top $top {*}$includes {*}$defines {*}$parameters {*}$boxes {*}$sources

# Build each RAM wrapper shape once. Flat, the engines' lane banks alone
# hold a million flops and the run needs more memory than the machine has.
# The name is given as a pattern because a single module may contain no such
# RAM, and a plain name that is not found stops the run.
set_keep_hierarchy -ports amv_ram_1r1w*

set_design_rules -same_polarity
set_thread_count $threads
read_sdc syn/constraints.sdc

# Keep the inner stages as hints for the equivalence check when a folder is given
say "$top: synthesizing"
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  synthesize -stages $::env(SYN_STAGES)
} else {
  synthesize
}
report_results

# Write the netlist and reports
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_design_area > $out_dir/area.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 5 -digits 1 > $out_dir/paths.txt
report_checks -path_count 40 -format end -digits 1 > $out_dir/endpoints.txt

# Report the worst slack of each clock, timed before repair
set summary [open $out_dir/summary.txt w]
puts $summary "cells [llength [get_cells *]]"
puts $summary "macros [llength [get_cells -filter is_macro==true *]]"
puts $summary "registers [llength [all_registers -cells]]"
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  set worst 1e30
  foreach pin [all_registers -clock $name -data_pins] {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  puts $summary "slack before repair $name $worst"
  report_checks -to [all_registers -clock $name -data_pins] -digits 1 > $out_dir/path_$name.txt
}
puts $summary "worst before repair [worst_slack]"

# Report the paths between the clocks against their bound, one line per endpoint
puts $summary "clocks [llength [all_clocks]]"
if {[llength [all_clocks]] > 1} {
  foreach {from to} {clk panel_clk panel_clk clk} {
    set file $out_dir/crossing_${from}_$to.txt
    report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count 100000 -format end -digits 1 > $file
    set handle [open $file]
    set count 0
    set worst ""
    foreach line [split [read $handle] "\n"] {
      if {[regexp {^Endpoint .*, slack (-?[0-9.]+)} $line -> slack]} {
        incr count
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
    }
    close $handle
    puts $summary "crossing_paths_${from}_$to $count"
    if {$worst ne ""} {
      puts $summary "crossing_slack_${from}_$to $worst"
    }
  }
}
close $summary
say "$top: done"
