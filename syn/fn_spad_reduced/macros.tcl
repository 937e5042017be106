# Bank placement of the reduced scratchpad

# Channel width of each group column and the street between the rows, in um
set channels {70 70 70 260 260}
set street 140.0

# Gaps between stacked macros and between the back edges of neighbouring group
# columns. Abutted macros left the wire to each bottom pin (rd_out[0], 48 nm
# above the edge) short to the macro below, and back-to-back columns broke the
# spacing rules of their obstructions.
set stack_gap 1.0
set column_gap 2.0

# Banks of each group column, top group first: WB half 0, WB half 1, the KVB
# (context 0 above) and the TB in two columns. A group is two columns of four
# macros with their pin edges facing a channel, where the selects of those
# banks sit and the group's share of the buses runs vertically. The two groups
# of a column are the ones whose answers the scratchpad ORs first, and their
# channels meet across the street, which carries the lane buses sideways.
set regions {
  {{32 33 34 35 36 37 38 39} {40 41 42 43 44 45 46 47}}
  {{48 49 50 51 52 53 54 55} {56 57 58 59 60 61 62 63}}
  {{64 65 66 67 68 69 70 71} {72 73 74 75 76 77 78 79}}
  {{0 1 2 3 4 5 6 7} {8 9 10 11 12 13 14 15}}
  {{16 17 18 19 20 21 22 23} {24 25 26 27 28 29 30 31}}
}

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]

source [file join [file dirname [info script]] .. layout tracks.tcl]

# One macro per bank, found by the bank index in its name
set banks [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_bank\\?\[([0-9]+)\\?\]} [$inst getName] -> bank]} {
    error "macros.tcl: no bank index in [$inst getName]"
  }
  if {[dict exists $banks $bank]} {
    error "macros.tcl: two macros in bank $bank"
  }
  dict set banks $bank $inst
}
if {[dict size $banks] != 80} {
  error "macros.tcl: expected 80 bank macros, found [dict size $banks]"
}

# Pin offsets of the master, in R0 and mirrored
set master [[dict get $banks 0] getMaster]
set width [$master getWidth]
set height [$master getHeight]
set pin_box [lindex [[lindex [[$master findMTerm {rd_out[0]}] getMPins] 0] getGeometry] 0]
set pin_layer [[$pin_box getTechLayer] getName]
set pin_x_r0 [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
set pin_x_my [expr {$width - $pin_x_r0}]
set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]

set horizontal_grid [[$block findTrackGrid [$tech findLayer $pin_layer]] getGridY]
set vertical_grid [[$block findTrackGrid [$tech findLayer M5]] getGridX]

# Array size, centred in the core
set column_height [expr {4 * $height + 3 * round($stack_gap * $dbu)}]
set array_width 0
foreach channel $channels {
  set array_width [expr {$array_width + 2 * $width + round($channel * $dbu)}]
}
set array_width [expr {$array_width + ([llength $channels] - 1) * round($column_gap * $dbu)}]
set array_height [expr {2 * $column_height + round($street * $dbu)}]
set core [$block getCoreArea]
if {$array_width > [$core dx] || $array_height > [$core dy]} {
  error "macros.tcl: the array needs [expr {$array_width / $dbu}] by\
    [expr {$array_height / $dbu}] um, more than the core"
}
set left [expr {[$core xMin] + ([$core dx] - $array_width) / 2}]
set bottom [expr {[$core yMin] + ([$core dy] - $array_height) / 2}]
set rows_y [list [expr {$bottom + $column_height + round($street * $dbu)}] $bottom]

proc place_bank {inst x y orient} {
  global dbu
  place_macro -macro_name [$inst getName] -orientation $orient -exact \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  $inst setPlacementStatus FIRM
}

# Each group: the left column mirrored with its pins on the right edge, the
# right column in R0 with its pins on the left edge. Pins sit on M4 tracks and
# the pin edge on an M5 track, or the router leaves shorts at the pin edges.
set x $left
foreach channel $channels region $regions {
  set left_x [on_track $x $pin_x_my $vertical_grid]
  set right_x [on_track [expr {$left_x + $width + round($channel * $dbu)}] $pin_x_r0 $vertical_grid]
  foreach group $region row_y $rows_y {
    set y [on_track $row_y $pin_y $horizontal_grid]
    for {set level 0} {$level < 4} {incr level} {
      place_bank [dict get $banks [lindex $group $level]] $left_x $y MY
      place_bank [dict get $banks [lindex $group [expr {$level + 4}]]] $right_x $y R0
      set y [on_track [expr {$y + $height + round($stack_gap * $dbu)}] $pin_y $horizontal_grid]
    }
  }
  puts [format "macros.tcl: banks %s to %s in columns at x %.3f and %.3f, channel %.3f um" \
    [lindex $region 0 0] [lindex $region 1 end] [expr {double($left_x) / $dbu}] \
    [expr {double($right_x) / $dbu}] [expr {double($right_x - $left_x - $width) / $dbu}]]
  set x [expr {$right_x + $width + round($column_gap * $dbu)}]
}
