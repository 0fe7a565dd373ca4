# Hold repair hook of the unit layouts, before CTS (PRE_CTS_TCL)
#
#   SN_CTS_HOLD_MARGIN  hold margin of the repair in CTS; the margin of the
#                       unit (HOLD_SLACK_MARGIN) then applies from global
#                       route on
# Each flow step runs in its own process, so the change ends with CTS.

if {[env_var_exists_and_non_empty SN_CTS_HOLD_MARGIN]} {
  set ::env(HOLD_SLACK_MARGIN) $::env(SN_CTS_HOLD_MARGIN)
}
source [file join [file dirname [info script]] repair.tcl]
