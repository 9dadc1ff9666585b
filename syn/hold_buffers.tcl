# HOLD BUFFER LIMIT
# The flow's repair calls take no limit on hold buffers from its settings, so
# each call made after this point gets TBA_HOLD_BUFFER_PERCENT added. A unit
# whose hold repair stops at the default of 20 % keeps negative hold slack.
# TBA_HOLD_REPAIR_FLAGS, where set, carries the router's own options for the
# same calls.
if {[info commands tba_flow_repair_timing] eq ""} {
  rename repair_timing_helper tba_flow_repair_timing
  proc repair_timing_helper {args} {
    set limit [list -max_buffer_percent $::env(TBA_HOLD_BUFFER_PERCENT)]
    if {[info exists ::env(TBA_HOLD_REPAIR_FLAGS)]} {
      lappend limit {*}$::env(TBA_HOLD_REPAIR_FLAGS)
    }
    tba_flow_repair_timing {*}$args {*}$limit
  }
}
