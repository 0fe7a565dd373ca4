# Post-synthesis setup timing at the WC corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set report_file $::env(SN_TIMING_REPORT)
set unit_depth 5000
set path_count 20
set array_units 3
set array_count 8

# Name helpers
# A kept module shows up as a hierarchy level (/) and a flattened one as a
# dotted prefix. Both count as the unit below sn_top.
proc unit_of { path } {
  if { [regexp {^([^/]+)/} $path -> unit] } {
    return $unit
  }
  if { [regexp {^([A-Za-z_][A-Za-z0-9_]*)\.} $path -> unit] } {
    return $unit
  }
  return "(top)"
}

proc pin_instance { name } {
  return [string range $name 0 [expr {[string last / $name] - 1}]]
}

proc array_of { name } {
  regsub {\$_[A-Za-z0-9_]*$} $name "" name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

proc pin_unit { pin } {
  if { [get_property $pin is_port] } {
    return "(port)"
  }
  return [unit_of [pin_instance [get_full_name $pin]]]
}

proc pin_array { pin } {
  set name [get_full_name $pin]
  if { [get_property $pin is_port] } {
    return [array_of $name]
  }
  return [array_of [pin_instance $name]]
}

proc ps { value } {
  return [format %.1f $value]
}

# Module of every instance path
# The canonical RTLIL names each elaborated module after its instance path,
# which maps a flop back to its RTL module and file.
set module_of [dict create]
set rtlil [open $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil r]
while { [gets $rtlil line] >= 0 } {
  if { [regexp "^module \\\\(\[A-Za-z0-9_\]+)\\\$$::env(DESIGN_NAME)\\.(\\S+)$" $line -> module path] } {
    dict set module_of $path $module
  }
}
close $rtlil

set file_of [dict create]
foreach source $::env(VERILOG_FILES) {
  regsub {^.*/(rtl/)} $source {\1} relative
  dict set file_of [file rootname [file tail $source]] $relative
}

# Module, file and signal of a flop or port name
proc rtl_of { name } {
  global module_of file_of
  set dotted [string map {/ .} $name]
  set parts [split $dotted .]
  set module $::env(DESIGN_NAME)
  set depth 0
  for { set i [expr {[llength $parts] - 1}] } { $i > 0 } { incr i -1 } {
    set prefix [join [lrange $parts 0 [expr {$i - 1}]] .]
    if { [dict exists $module_of $prefix] } {
      set module [dict get $module_of $prefix]
      set depth $i
      break
    }
  }
  set signal [join [lrange $parts $depth end] .]
  regsub {\$_[A-Za-z0-9_]*$} $signal "" signal
  regsub {(\[[0-9]+\])+$} $signal "" signal
  set file "?"
  if { [dict exists $file_of $module] } {
    set file [dict get $file_of $module]
  }
  return [list $module $file $signal]
}

# Flops that abc or opt renamed are known by their output net instead
proc flop_net_array { inst } {
  foreach iterm [$inst getITerms] {
    if { [$iterm isOutputSignal] && [$iterm getNet] != "NULL" } {
      set name [array_of [string map {\\ ""} [[$iterm getNet] getName]]]
      if { ![regexp {(^|[/.])_[0-9]+_$} $name] } {
        return $name
      }
    }
  }
  return "(unnamed)"
}

# Cells, macros and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set latches 0
set cell_area 0.0
set macro_area 0.0
set units [dict create]
set arrays [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set name [string map {\\ ""} [$inst getName]]
  set unit [unit_of $name]
  if { ![dict exists $units $unit] } {
    dict set units $unit {0 0 0 0.0 0.0}
  }
  lassign [dict get $units $unit] unit_cells unit_flops unit_macros unit_area unit_macro_area
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    incr unit_macros
    set unit_macro_area [expr {$unit_macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
    incr unit_cells
    set unit_area [expr {$unit_area + $area}]
    if { [regexp {^D[HL]Lx} [$master getName]] } {
      incr latches
    }
    if { [$master isSequential] } {
      incr unit_flops
      set array [array_of $name]
      if { [regexp {(^|[/.])_[0-9]+_$} $array] } {
        set array [flop_net_array $inst]
      }
      set key [list $unit $array]
      if { ![dict exists $arrays $key] } {
        dict set arrays $key {0 0.0}
      }
      lassign [dict get $arrays $key] bits bits_area
      dict set arrays $key [list [incr bits] [expr {$bits_area + $area}]]
    }
  }
  dict set units $unit [list $unit_cells $unit_flops $unit_macros $unit_area $unit_macro_area]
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

# Report
set out [open $report_file.tmp w]
puts $out "$::env(DESIGN_NAME) $::env(FLOW_VARIANT) build after synthesis, $corner corner,\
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

# Cells by unit
set unit_rows [lsort -real -decreasing -index {1 3} [lmap {unit row} $units {list $unit $row}]]
puts $out ""
puts $out "Cells and area by unit"
puts $out [format "%-16s %10s %10s %8s %14s %14s" unit cells flops macros cell_um2 macro_um2]
foreach unit_row $unit_rows {
  lassign $unit_row unit row
  lassign $row unit_cells unit_flops unit_macros unit_area unit_macro_area
  puts $out [format "%-16s %10d %10d %8d %14.1f %14.1f" $unit $unit_cells $unit_flops \
    $unit_macros $unit_area $unit_macro_area]
}

# Largest flop arrays of the largest units
puts $out ""
puts $out "Largest flop arrays in the $array_units largest units"
puts $out [format "%-16s %8s %12s  %s" unit bits area_um2 array]
foreach unit_row [lrange $unit_rows 0 [expr {$array_units - 1}]] {
  set unit [lindex $unit_row 0]
  set rows {}
  dict for {key value} $arrays {
    if { [lindex $key 0] == $unit } {
      lappend rows [list [lindex $key 1] {*}$value]
    }
  }
  foreach row [lrange [lsort -integer -decreasing -index 1 $rows] 0 [expr {$array_count - 1}]] {
    lassign $row array bits bits_area
    puts $out [format "%-16s %8d %12.1f  %s" $unit $bits $bits_area $array]
  }
}

# Worst path per pair of arrays
# Many endpoints of one bus share a path, so we keep the worst path for each
# start and end array and describe it down to the RTL signals.
puts $out ""
puts $out "Worst path per pair of start and end arrays"
set seen [dict create]
set report_pairs {}
set rank 0
foreach path_end $path_ends {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set pair [list [pin_array $start] [pin_array $end]]
  if { [dict exists $seen $pair] } {
    continue
  }
  dict set seen $pair 1
  incr rank

  set levels 0
  set through {}
  set first_net ""
  set points [get_property $path_end points]
  foreach point $points {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] || [get_property $pin direction] != "output" } {
      continue
    }
    incr levels
    set net [get_nets -quiet -of_objects $pin]
    if { $net != "" } {
      set net_name [array_of [get_full_name $net]]
      if { ![regexp {(^|[/.])_[0-9]+_$} $net_name] && [lsearch -exact $through $net_name] < 0 } {
        lappend through $net_name
        if { $first_net == "" } {
          set first_net [get_full_name $net]
        }
      }
    }
  }
  if { ![get_property $start is_port] } {
    incr levels -1
  }
  set arrival [get_property [lindex $points end] arrival]

  puts $out [format "%d  slack %s ps  arrival %s ps  levels %d" $rank \
    [ps [get_property $path_end slack]] [ps $arrival] $levels]
  foreach {label pin} [list from $start to $end] {
    set name [get_full_name $pin]
    if { ![get_property $pin is_port] } {
      set name [pin_instance $name]
    }
    if { [regexp {(^|[/.])_[0-9]+_$} [array_of $name]] && $label == "from" && $first_net != "" } {
      set name $first_net
    }
    lassign [rtl_of $name] module file signal
    puts $out [format "   %-8s %s  %s  %s" $label $file $signal [array_of $name]]
  }
  if { $through != {} } {
    puts $out [format "   %-8s %s" through [join [lrange $through 0 7] " "]]
  }
  lappend report_pairs [list [get_full_name $start] [get_full_name $end]]
  if { $rank == $path_count } {
    break
  }
}
close $out
file rename -force $report_file.tmp $report_file

# Full reports of the paths above
# report_checks frees the path ends found above, so it runs last.
set paths_file [file rootname $report_file]_paths.rpt
file delete -force $paths_file
proc pin_or_port { name } {
  set pin [get_pins -quiet $name]
  if { $pin == "" } {
    set pin [get_ports $name]
  }
  return $pin
}
foreach pair $report_pairs {
  lassign $pair start end
  report_checks -from [pin_or_port $start] -to [pin_or_port $end] -path_delay max \
    -corner $corner -format full -fields {fanout cap slew} -digits 1 >> $paths_file
}
