# Macro placement for pin access

# Read the track grids of the pin layer and the layer above
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
lassign [[$block findTrackGrid [$tech findLayer M5]] getGridPatternX 0] m5_origin m5_count m5_step
lassign [[$block findTrackGrid [$tech findLayer M4]] getGridPatternY 0] m4_origin m4_count m4_step

proc track_offset {value origin step offset} {
  set shift [expr {($origin + $offset - $value) % $step}]
  if {$shift > $step / 2} {
    set shift [expr {$shift - $step}]
  }
  return $shift
}

proc pin_centers {inst} {
  set centers {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set box [$iterm getBBox]
      lappend centers [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
    }
  }
  return $centers
}

# Shift each macro by less than a track so that its pin column lies midway
# between two M5 tracks, with every pin centred on an M4 track. Where an M5 track
# crosses the 24 nm wide pins, the router drops a via on each pin. Its minimum
# area patch then reaches the macro's M4 rails 24 nm inside the pin column, and
# the pins of one column crowd onto that single M5 track.
set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  lassign [lindex [pin_centers $inst] 0] center_x center_y
  set dx [track_offset $center_x $m5_origin $m5_step [expr {$m5_step / 2}]]
  set dy [track_offset $center_y $m4_origin $m4_step 0]

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  set box [$inst getBBox]
  set x [expr {double([$box xMin] + $dx) / $dbu}]
  set y [expr {double([$box yMin] + $dy) / $dbu}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation [$inst getOrient] -exact
  $inst setPlacementStatus $status
  puts [format "macro pins: %s %s moved by %d, %d nm" [$inst getName] [$inst getOrient] \
    [expr {$dx * 1000 / $dbu}] [expr {$dy * 1000 / $dbu}]]
  incr moved

  # Stop on a pin that is still under an M5 track or off its M4 track
  foreach center [pin_centers $inst] {
    lassign $center center_x center_y
    if {[track_offset $center_x $m5_origin $m5_step [expr {$m5_step / 2}]] != 0
        || [track_offset $center_y $m4_origin $m4_step 0] != 0} {
      error "macro pins: [$inst getName] has a pin off the access grid at $center_x $center_y"
    }
  }
}
puts "macro pins: $moved macros placed for pin access"
