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
read_rtl -top $top {*}$files
set_reset_inputs rst_ni
set_design_rules -same_polarity
link_design $top
read_sdc $sdc

# Build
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
