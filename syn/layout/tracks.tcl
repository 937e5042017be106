# Track alignment for scripted macro placement

# Smallest value from start on, at which value + offset lies on a track
proc on_track {start offset grid} {
  set origin [lindex $grid 0]
  set step [expr {[lindex $grid 1] - $origin}]
  set miss [expr {($start + $offset - $origin) % $step}]
  if {$miss < 0} {
    set miss [expr {$miss + $step}]
  }
  if {$miss == 0} {
    return $start
  }
  return [expr {$start + $step - $miss}]
}
