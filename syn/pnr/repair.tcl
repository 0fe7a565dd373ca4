# Hold repair hook of the unit layouts
#
# The flow sources this file before global route (PRE_GLOBAL_ROUTE_TCL), and
# repair_cts.tcl sources it before CTS. It wraps the flow's repair_timing
# helper:
#   SN_HOLD_BUFFER_PERCENT  cap on the buffers that one repair may insert, as
#                           a percentage of the instances (the tool's default
#                           is 20)
# The check after routing and the SDC are not touched.

if {[info procs sn_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper sn_flow_repair_timing_helper
}

proc repair_timing_helper { args } {
  if {[env_var_exists_and_non_empty SN_HOLD_BUFFER_PERCENT]} {
    lappend args -max_buffer_percent $::env(SN_HOLD_BUFFER_PERCENT)
  }
  sn_flow_repair_timing_helper {*}$args
}
