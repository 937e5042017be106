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
}
