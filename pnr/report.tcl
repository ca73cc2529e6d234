# Routed unit report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc

set report [open $::env(REPORTS_DIR)/unit_report.txt w]

proc put {report key value} {
  puts $report "$key $value"
  puts "report: $key $value"
}

# Count cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type] || [string match ENDCAP* $type]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
put $report cells $cells
put $report macros $macros
put $report area [format %.1f [expr {$cell_area + $macro_area}]]
put $report core_area [format %.1f $core_area]
put $report utilisation [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# Check that every signal net with two pins or more has wires
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "report: unrouted net [$net getName]"
  }
}
put $report nets $nets
put $report unrouted $unrouted

# Count the router's remaining violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file]
  set text [read $handle]
  close $handle
  set violations [regexp -all -line {^\s*violation type:} $text]

  # Refuse a report that holds text but no violation that can be read
  if {$violations == 0 && [string trim $text] ne ""} {
    puts "report: violation report not understood, $drc_file"
  } else {
    put $report drc $violations
  }
} else {
  puts "report: no violation report $drc_file"
}

# Count the ports that lack a minimum or maximum delay
set ports_file $::env(REPORTS_DIR)/unit_port_delays.txt
check_setup -verbose -no_input_delay -no_output_delay > $ports_file
set handle [open $ports_file]
set missing 0
foreach {line count} [regexp -all -inline {There (?:is|are) (\d+) (?:input|output) ports? missing} [read $handle]] {
  incr missing $count
}
close $handle
put $report ports_without_delay $missing

# Extract the routed parasitics
# Extraction keeps no parasitics over a short. Where the router left
# violations, which fail the unit anyway, faults are let through so that the
# slacks can still be read.
set extract_options {}
if {![info exists violations] || $violations > 0} {
  set extract_options -allow_connection_faults
}
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES) {*}$extract_options
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# Time the ports from the routed tree
source [file join [file dirname [info script]] clock_insertion.tcl]
apply_clock_insertion
foreach clock [all_clocks] {
  set clock_name [get_full_name $clock]
  put $report "insertion_$clock_name" $::clock_insertion($clock_name)
}

# Report setup and hold at each corner
foreach corner {WC BC} {
  put $report "setup_$corner" [format %.1f [worst_slack -max -corner $corner]]
  put $report "hold_$corner" [format %.1f [worst_slack -min -corner $corner]]
  report_checks -corner $corner -path_delay max -group_path_count 5 -digits 1 \
    > $::env(REPORTS_DIR)/unit_setup_$corner.txt
  report_checks -corner $corner -path_delay min -group_path_count 5 -digits 1 \
    > $::env(REPORTS_DIR)/unit_hold_$corner.txt
}

# Report the paths between the clocks against their bound, worst over both corners
set clock_names [lsort [lmap clock [all_clocks] {get_full_name $clock}]]
put $report clocks [llength $clock_names]
if {[llength $clock_names] > 1} {
  foreach {from to} {clk panel_clk panel_clk clk} {
    set count 0
    set worst ""
    foreach corner {WC BC} {
      set paths [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
        -corner $corner -group_path_count 100000 -endpoint_path_count 1]
      set count [expr {max($count, [llength $paths])}]
      foreach path $paths {
        set slack [get_property $path slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
      report_checks -from [get_clocks $from] -to [get_clocks $to] -corner $corner -path_delay max \
        -group_path_count 5 -digits 1 > $::env(REPORTS_DIR)/unit_crossing_${from}_${to}_$corner.txt
    }
    put $report "crossing_paths_${from}_$to" $count
    if {$worst ne ""} {
      put $report "crossing_slack_${from}_$to" [format %.1f $worst]
    }
  }
}

# Write the routed netlist without physical cells
write_verilog -remove_cells [find_physical_only_masters] $::env(RESULTS_DIR)/5_route.v
put $report netlist 5_route.v
close $report
