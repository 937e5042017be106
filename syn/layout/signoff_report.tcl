# Worst and failing endpoints per corner and side

foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set prefix $::env(REPORTS_DIR)/signoff_${corner}_${side}
    report_checks -corner $corner -path_delay $delay -format end \
      -group_path_count 1 > ${prefix}_worst.rpt
    report_checks -corner $corner -path_delay $delay -format end \
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 > ${prefix}_failing.rpt
  }

  # Clock insertion, against the input and output insertion of the SDC
  report_clock_latency -clock clk_i -corner $corner > $::env(REPORTS_DIR)/signoff_${corner}_clock.rpt

  # Worst output hold path with both clock paths
  report_checks -corner $corner -path_delay min -to [all_outputs] -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_${corner}_output_hold.rpt

  # Library slew and load limits
  set prefix $::env(REPORTS_DIR)/signoff_${corner}_limits
  report_check_types -corner $corner -max_slew -max_capacitance -no_line_splits > ${prefix}_worst.rpt
  report_check_types -corner $corner -max_slew -max_capacitance -violators -no_line_splits \
    > ${prefix}_failing.rpt
}

# Signal nets without wires
# The flow's metrics give no count of open nets, and its own check after
# detailed routing only stops the run. We count every signal net with two or
# more pins and no wire, and name each one.
set routing [open $::env(REPORTS_DIR)/signoff_routing.rpt w]
set nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $routing "signal nets $nets"
puts $routing "unrouted nets [llength $unrouted]"
puts $routing "design routed [design_is_routed]"
foreach name $unrouted {
  puts $routing "unrouted $name"
}
close $routing
