# Hold repair past the buffer cap

# The flow's hold repair after global routing stops at its cap of new buffers,
# and detailed routing then gives the launching flops less clock insertion than
# the global route estimate did, which output hold checks feel in full. Where a
# unit sets HOLD_BUFFER_PERCENT, hold is repaired once more to its margin with
# that cap. Reaching the cap stops this pass with an error, but the buffers
# stay, so the layout goes on and its report shows what is left.
estimate_parasitics -global_routing
if {[info exists ::env(HOLD_BUFFER_PERCENT)] && $::env(HOLD_BUFFER_PERCENT) ne ""} {
  set margin 0
  if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
    set margin $::env(HOLD_SLACK_MARGIN)
  }
  if {[catch {repair_timing -hold -hold_margin $margin -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose} message]} {
    puts "hold_repair.tcl: $message"
  }
  estimate_parasitics -global_routing
}

# Slew and load after hold repair
# The flow repairs slew and load only before its hold repair, and hold repair
# may put a small buffer ahead of a net of high fan-out (in fn_vqdec a BUFx2
# drove eight loads at 483 ps against the library's 320 ps). The design is
# therefore repaired again here, and the new and resized cells are placed and
# routed.
set limits {}
foreach {variable option} {SLEW_MARGIN -slew_margin CAP_MARGIN -cap_margin} {
  if {[info exists ::env($variable)] && $::env($variable) ne ""} {
    lappend limits $option $::env($variable)
  }
}
repair_design {*}$limits -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
