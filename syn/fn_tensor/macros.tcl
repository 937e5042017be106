# Drain RAM placement of the tensor engine
#
# The four register files of the partial sum RAM stand in one column near the
# left edge of the core, all mirrored (MY), so their pin edge faces the logic
# on the right. Each is put where its M4 pins lie on M4 tracks and the pin
# edge on an M5 track, so the router reaches every pin on a track. With the
# macro placer's positions the router left shorts at most of the pin edges.

set ram_inset 30.0
set ram_gap 12.0
set ram_orient MY

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]

source [file join [file dirname [info script]] .. layout tracks.tcl]

set rams {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend rams [list [$inst getName] $inst]
  }
}
set rams [lsort -dictionary -index 0 $rams]
if {[llength $rams] != 4} {
  error "macros.tcl: expected 4 drain RAMs, found [llength $rams]"
}

# Pin centre of the master, after the mirror
set master [[lindex $rams 0 1] getMaster]
set width [$master getWidth]
set height [$master getHeight]
set pin_box [lindex [[lindex [[$master findMTerm {rdata_out[0]}] getMPins] 0] getGeometry] 0]
set pin_layer [[$pin_box getTechLayer] getName]
set pin_x [expr {$width - ([$pin_box xMin] + [$pin_box xMax]) / 2}]
set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]

set horizontal_grid [[$block findTrackGrid [$tech findLayer $pin_layer]] getGridY]
set vertical_grid [[$block findTrackGrid [$tech findLayer M5]] getGridX]

# Column, centred in height
set core [$block getCoreArea]
set gap [expr {round($ram_gap * $dbu)}]
set column_height [expr {4 * $height + 3 * $gap}]
set x [on_track [expr {[$core xMin] + round($ram_inset * $dbu)}] $pin_x $vertical_grid]
set y [expr {[$core yMin] + ([$core dy] - $column_height) / 2}]

foreach ram $rams {
  lassign $ram name inst
  set y [on_track $y $pin_y $horizontal_grid]
  place_macro -macro_name $name -orientation $ram_orient -exact \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  set box [$inst getBBox]
  puts [format "macros.tcl: %s at %.3f %.3f %s, pin edge at x %.3f" $name \
    [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
    [$inst getOrient] [expr {double([$box xMax]) / $dbu}]]
  set y [expr {$y + $height + $gap}]
}
