# Port-to-port combinational paths of one synthesized unit (OpenSTA)

set unit $::env(SN_UNIT)
set design sn_$unit
set ::env(DESIGN_NAME) $design

foreach lib $::env(SN_PORTS_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SN_PORTS_NETLIST)
link_design $design
read_sdc $::env(SN_PORTS_SDC)

# Allow-list rows of this unit: unit, from, to, budget, reason
set allowed [dict create]
set file [open $::env(SN_PORTS_ALLOW)]
while { [gets $file line] >= 0 } {
  set line [string trim $line]
  if { $line eq "" || [string index $line 0] eq "#" } {
    continue
  }
  set fields [regexp -all -inline {\S+} $line]
  if { [llength $fields] < 5 } {
    puts "ERROR: allow-list row without a reason: $line"
    exit 1
  }
  lassign $fields row_unit from to budget
  if { $row_unit eq $unit } {
    dict set allowed "$from $to" $budget
  }
}
close $file

# Bus bits are folded, so one row covers every bit of a port
proc port_base { name } {
  regsub {\[[0-9]+\]$} $name "" base
  return $base
}

# Every input but the clock and the reset, one bus at a time
set buses [dict create]
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if { $name ne "rst_n" } {
    dict lappend buses [port_base $name] $port
  }
}

set found [dict create]
dict for {bus ports} $buses {
  set paths [find_timing_paths -from $ports -to [all_outputs] -unconstrained \
    -group_path_count 100000 -endpoint_path_count 1 -path_delay max]
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    set points [get_property $path points]
    set delay [expr {[get_property [lindex $points end] arrival] -
      [get_property [lindex $points 0] arrival]}]
    set slack [get_property $path slack]
    set key "$bus [port_base $end]"
    if { ![dict exists $found $key] || [lindex [dict get $found $key] 1] > $slack } {
      dict set found $key [list $delay $slack]
    }
  }
}

# Report, worst first, and fail on a pair the allow-list lacks, on one whose
# budget is not the one the SDC gives it, and on negative slack
set report [open $::env(SN_PORTS_REPORT) w]
set failed 0
set rows [lsort -real -decreasing -index 1 [lmap {key value} $found { list $key {*}$value }]]
puts $report [format "%-4s %-28s %-28s %8s %8s %8s %s" unit from to delay sdc listed status]
foreach row $rows {
  lassign $row key delay slack
  lassign $key from to
  set sdc_budget [expr {$delay + $slack}]
  set listed -
  if { ![dict exists $allowed $key] } {
    set status "not listed"
  } else {
    set listed [dict get $allowed $key]
    if { abs($listed - $sdc_budget) > 1.0 } {
      set status "listed budget differs from the SDC"
    } elseif { $slack < 0.0 } {
      set status "over budget"
    } else {
      set status allowed
    }
  }
  if { $status ne "allowed" } {
    incr failed
  }
  puts $report [format "%-4s %-28s %-28s %8.1f %8.1f %8s %s" $unit $from $to $delay $sdc_budget \
    $listed $status]
}
foreach key [dict keys $allowed] {
  if { ![dict exists $found $key] } {
    lassign $key from to
    puts $report [format "%-4s %-28s %-28s %8s %8s %8s %s" $unit $from $to - - \
      [dict get $allowed $key] "listed, not found"]
  }
}
close $report

puts "ports $unit: [dict size $found] port pairs, $failed failing"
if { $failed } {
  exit 1
}
exit 0
