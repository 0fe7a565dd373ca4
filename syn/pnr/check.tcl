# Routed unit: connectivity, extraction and timing at every corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

set report_file $::env(SN_PNR_REPORT)
set paths_file [file rootname $report_file]_paths.rpt

# Cells and macros
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![$master isFiller] && [$master getType] ne "CORE_WELLTAP" } {
    incr cells
  }
}

# Rows without a tap cell
# Row pieces cut short beside a macro can miss their tap and endcap, and a
# cell placed there has no well tie, so we count them.
set tap_master $::env(TAP_CELL_NAME)
set taps [dict create]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] eq $tap_master } {
    set box [$inst getBBox]
    dict lappend taps [$box yMin] [list [$box xMin] [$box xMax]]
  }
}
set untapped_rows 0
foreach row [$block getRows] {
  set box [$row getBBox]
  set tapped 0
  if { [dict exists $taps [$box yMin]] } {
    foreach span [dict get $taps [$box yMin]] {
      if { [lindex $span 0] >= [$box xMin] && [lindex $span 1] <= [$box xMax] } {
        set tapped 1
        break
      }
    }
  }
  if { !$tapped } {
    incr untapped_rows
  }
}

# Signal nets left without a wire
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
set routed [design_is_routed -verbose]

# Parasitics from the routed wires
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
set spef_file $::env(RESULTS_DIR)/5_4_check.spef
write_spef $spef_file
read_spef $spef_file

proc ps { value } {
  return [format %.1f $value]
}

# Report
set out [open $report_file.tmp w]
set paths [open $paths_file w]
puts $out "$::env(DESIGN_NAME) $::env(FLOW_VARIANT) build after detailed route,\
  clk [ps [get_property [get_clocks clk] period]] ps"
puts $out ""
puts $out [format "%-28s %s" "cells" $cells]
puts $out [format "%-28s %s" "macros" $macros]
puts $out [format "%-28s %s" "signal nets" $signal_nets]
puts $out [format "%-28s %s" "unrouted nets" $unrouted]
puts $out [format "%-28s %s" "design is routed" $routed]
puts $out [format "%-28s %s" "rows without a tap" $untapped_rows]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 1 -endpoint_path_count 1]
    if { [llength $path_ends] == 0 } {
      error "no $check paths at corner $corner"
    }
    set worst [get_property [lindex $path_ends 0] slack]
    set failing 0
    foreach path_end [find_timing_paths -path_delay $delay -scenes $corner -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1] {
      if { [get_property $path_end slack] < 0 } {
        incr failing
      }
    }
    puts $out [format "%-28s %s" "$corner $check slack ps" [ps $worst]]
    puts $out [format "%-28s %s" "$corner $check failing endpoints" $failing]
    puts $paths "$corner $check"
    report_checks -path_delay $delay -scenes $corner -group_path_count 5 -endpoint_path_count 1 \
      -fields {fanout} -format full_clock > $paths_file.part
    set part [open $paths_file.part r]
    puts $paths [read $part]
    close $part
  }
}
file delete $paths_file.part

# Port to port paths
# A combinational path between two interface ports gets no time under the
# half-period split, so we report these paths apart for the designer.
set feedthrough [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max \
  -scenes [lindex $::env(CORNERS) 0] -sort_by_slack -group_path_count 1000000 -endpoint_path_count 1]
set feedthrough_failing 0
foreach path_end $feedthrough {
  if { [get_property $path_end slack] < 0 } {
    incr feedthrough_failing
  }
}
if { [llength $feedthrough] > 0 } {
  set worst_feedthrough [ps [get_property [lindex $feedthrough 0] slack]]
} else {
  set worst_feedthrough none
}
puts $out ""
puts $out [format "%-28s %s" "port to port paths" [llength $feedthrough]]
puts $out [format "%-28s %s" "port to port worst slack ps" $worst_feedthrough]
puts $out [format "%-28s %s" "port to port failing" $feedthrough_failing]
close $paths
close $out
file rename -force $report_file.tmp $report_file
