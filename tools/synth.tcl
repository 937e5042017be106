# Synthesis of one block at the slow corner
lassign $argv top file_list sdc out_dir
set libs [lrange $argv 4 end]
file mkdir $out_dir
if {[info exists ::env(SYN_THREADS)]} {
  set_thread_count $::env(SYN_THREADS)
}

# Libraries
foreach lib $libs {
  read_liberty $lib
}
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Sources from the flattened file list
set files {}
set handle [open $file_list]
foreach word [split [read $handle]] {
  if {$word eq ""} {
    continue
  } elseif {[string match +incdir+* $word]} {
    foreach folder [split [string range $word 8 end] +] {
      if {$folder ne ""} { read_rtl -include $folder }
    }
  } elseif {[string match +define+* $word]} {
    foreach define [split [string range $word 8 end] +] {
      if {$define ne ""} { read_rtl -define $define }
    }
  } elseif {[string match -* $word]} {
    error "synth.tcl: option $word in $file_list"
  } else {
    lappend files $word
  }
}
close $handle

# Units kept as modules, so that each has its own figures
set units {}
if {[info exists ::env(SYN_UNITS)]} {
  set units [string trim $::env(SYN_UNITS)]
}
if {$units ne ""} {
  set_keep_hierarchy -in_place {*}$units
}
read_rtl -top $top {*}$files
set_reset_inputs rst_ni
set_design_rules -same_polarity
link_design $top
read_sdc $sdc

# Build against 90% of the period by the layout estimate. At the full period gatesyn
# spends all the time that estimate leaves on area, and builds wide sums as ripple chains
# that fail results.rpt, which times the netlist without the repair the estimate counts on.
set aim 0.9
if {[info exists ::env(SYN_AIM)] && $::env(SYN_AIM) ne ""} {
  set aim $::env(SYN_AIM)
}
set_layout_estimate -figures [list aim $aim]
synthesize -stages $out_dir/stages

# Results
write_verilog $out_dir/$top.v
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_checks -path_count 20 > $out_dir/timing.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# Failing endpoints of the whole block, one line each
report_checks -slack_max 0 -path_count 1000000 -format end > $out_dir/failing.rpt
set handle [open $out_dir/failing.rpt]
set failing_count [regexp -all -line {^Endpoint .*, slack -} [read $handle]]
close $handle
set handle [open $out_dir/results.rpt a]
puts $handle "failing endpoints $failing_count"
close $handle

# Worst endpoints of each kept instance
if {$units ne ""} {
  set instances {}
  foreach cell [get_cells *] {
    set name [get_full_name $cell]
    set slash [string first / $name]
    if {$slash > 0} {
      dict set instances [string range $name 0 [expr {$slash - 1}]] 1
    }
  }
  set report $out_dir/units.rpt
  set summary $out_dir/units_summary.rpt
  set failing $out_dir/units_failing.tmp
  close [open $report w]
  set handle [open $summary w]
  puts $handle [format "%-18s %10s %10s %14s" instance cells failing "negative sum"]
  close $handle
  foreach instance [lsort [dict keys $instances]] {
    set handle [open $report a]
    puts $handle "== $instance"
    close $handle
    set ends [get_cells $instance/*]
    report_checks -to $ends -path_count 10 -format end >> $report
    report_checks -to $ends >> $report

    # Failing endpoints and their summed slack
    report_checks -to $ends -slack_max 0 -path_count 1000000 -format end > $failing
    set count 0
    set sum 0.0
    set handle [open $failing]
    foreach line [split [read $handle] \n] {
      if {[regexp {^Endpoint .*, slack (-?[0-9.]+)} $line -> slack]} {
        incr count
        set sum [expr {$sum + $slack}]
      }
    }
    close $handle
    set handle [open $summary a]
    puts $handle [format "%-18s %10d %10d %14.1f" $instance [llength $ends] $count $sum]
    close $handle
  }
  file delete $failing
}
