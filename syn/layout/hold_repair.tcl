# Hold repair past the buffer cap

# The flow's hold repair after global routing stops at its cap of new buffers,
# and detailed routing then gives the launching flops less clock insertion than
# the global route estimate did, which output hold checks feel in full. Where a
# unit sets HOLD_BUFFER_PERCENT, hold is repaired once more to its margin with
# that cap, and the new buffers are placed and routed. Reaching the cap stops
# this pass with an error, but the buffers stay, so the layout goes on and its
# report shows what is left.
if {[info exists ::env(HOLD_BUFFER_PERCENT)] && $::env(HOLD_BUFFER_PERCENT) ne ""} {
  set margin 0
  if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
    set margin $::env(HOLD_SLACK_MARGIN)
  }
  estimate_parasitics -global_routing
  if {[catch {repair_timing -hold -hold_margin $margin -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose} message]} {
    puts "hold_repair.tcl: $message"
  }
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
}
