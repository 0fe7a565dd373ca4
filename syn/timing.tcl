# Post-synthesis setup timing at the WC corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set report_file $::env(SN_TIMING_REPORT)
set unit_depth 5000

# Cells, macros and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set latches 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
    if { [regexp {^D[HL]Lx} [$master getName]] } {
      incr latches
    }
  }
}

# Yosys check result
set check_problems ""
set check_file [open $::env(REPORTS_DIR)/synth_check.txt r]
regexp {Found and reported (\d+) problems} [read $check_file] -> check_problems
close $check_file

# Reset paths
# rst_n fans out to every reset flop with no buffer tree until the floorplan
# repair, so we report its worst path on its own and leave it out below.
set reset_paths [find_timing_paths -from [get_ports rst_n] -path_delay max -corner $corner \
  -group_path_count 1]
set reset_slack [get_property [lindex $reset_paths 0] slack]
set_false_path -from [get_ports rst_n]

# Data paths
set worst [worst_slack -corner $corner -max]
set tns [total_negative_slack -corner $corner -max]
set failing [sta::endpoint_violation_count max]
set path_ends [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
  -group_path_count $unit_depth -endpoint_path_count 1]

proc pin_unit { pin } {
  set name [get_full_name $pin]
  if { [string first / $name] < 0 } {
    return "(port)"
  }
  regexp {^[^./]+} $name unit
  return $unit
}

proc ps { value } {
  return [format %.1f $value]
}

# Report
set out [open $report_file.tmp w]
puts $out "sn_top $::env(FLOW_VARIANT) build after synthesis, $corner corner,\
  clk [ps [get_property [get_clocks clk] period]] ps"
puts $out ""
puts $out [format "%-28s %s" "cells" $cells]
puts $out [format "%-28s %s" "macros" $macros]
puts $out [format "%-28s %s" "latches" $latches]
puts $out [format "%-28s %s" "cell area um2" [format %.1f $cell_area]]
puts $out [format "%-28s %s" "macro area um2" [format %.1f $macro_area]]
puts $out [format "%-28s %s" "yosys check problems" $check_problems]
puts $out [format "%-28s %s" "worst setup slack ps" [ps $worst]]
puts $out [format "%-28s %s" "total negative slack ps" [ps $tns]]
puts $out [format "%-28s %s" "failing endpoints" $failing]
puts $out [format "%-28s %s" "worst rst_n slack ps" [ps $reset_slack]]

puts $out ""
puts $out "Ten worst endpoints (rst_n paths left out)"
puts $out [format "%-4s %10s %10s  %s" rank slack_ps arrival_ps "startpoint -> endpoint"]
set rank 0
foreach path_end [lrange $path_ends 0 9] {
  incr rank
  set arrival [get_property [lindex [get_property $path_end points] end] arrival]
  puts $out [format "%-4d %10s %10s  %s -> %s" $rank [ps [get_property $path_end slack]] \
    [ps $arrival] [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Worst slack by unit
set unit_worst [dict create]
set unit_failing [dict create]
foreach path_end $path_ends {
  set unit [pin_unit [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  if { ![dict exists $unit_worst $unit] } {
    dict set unit_worst $unit $slack
    dict set unit_failing $unit 0
  }
  if { $slack < 0 } {
    dict incr unit_failing $unit
  }
}
puts $out ""
puts $out "Worst slack by unit of the endpoint, over the [llength $path_ends] worst endpoints"
puts $out [format "%-24s %10s %10s" unit slack_ps failing]
dict for {unit slack} $unit_worst {
  puts $out [format "%-24s %10s %10s" $unit [ps $slack] [dict get $unit_failing $unit]]
}
close $out
file rename -force $report_file.tmp $report_file
