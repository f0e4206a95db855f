# Macro pin access

# Find a macro's pin column and its side
proc pin_column {inst} {
  set box [$inst getBBox]
  set low {}
  set high {}
  set layers {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        if {![$shape isVia]} {
          lappend layers [[$shape getTechLayer] getName]
        }
      }
    }
    set pin [$iterm getBBox]
    if {$low eq {} || [$pin xMin] < $low} {
      set low [$pin xMin]
    }
    if {$high eq {} || [$pin xMax] > $high} {
      set high [$pin xMax]
    }
  }
  set layers [lsort -unique $layers]
  if {[llength $layers] != 1} {
    error "macro pins: [$inst getName] has its signal pins on layers {$layers}, not on one"
  }
  if {$low == [$box xMin]} {
    set inward 1
  } elseif {$high == [$box xMax]} {
    set inward -1
  } else {
    error "macro pins: [$inst getName] has no pin column on its left or right edge"
  }
  return [list $low $high $inward [lindex $layers 0]]
}

# Shift to a grid position
proc grid_shift {value origin step target} {
  set shift [expr {($origin + $target - $value) % $step}]
  if {$shift > $step / 2} {
    set shift [expr {$shift - $step}]
  }
  return $shift
}

# Span of the outer track, pin column and two inner tracks
proc access_band {center inward step width} {
  set outer [expr {$center - $inward * $step / 2}]
  set inner [expr {$center + $inward * 3 * $step / 2}]
  set low [expr {min($outer, $inner) - $width / 2}]
  set high [expr {max($outer, $inner) + $width - $width / 2}]
  return [list $low $high]
}

# Test a strap and its spacing against a span
proc strap_reaches {strap layer low high} {
  lassign $strap strap_low strap_high
  set spacing [$layer getSpacing [expr {$strap_high - $strap_low}]]
  return [expr {$strap_high + $spacing > $low && $strap_low - $spacing < $high}]
}

# Stop on a pin off its access grid
proc check_pins {inst upper_grid pin_grid} {
  lassign $upper_grid upper_origin upper_step
  lassign $pin_grid pin_origin pin_step
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set center_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
    set center_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
    if {[grid_shift $center_x $upper_origin $upper_step [expr {$upper_step / 2}]] != 0
        || [grid_shift $center_y $pin_origin $pin_step 0] != 0} {
      error "macro pins: [$inst getName] has pin [[$iterm getMTerm] getName] off the access grid at $center_x $center_y"
    }
  }
}

# Read one layer's straps from the grid script
proc grid_straps {script layer_name dbu} {
  set reader [interp create]
  $reader eval {
    proc options {words flags} {
      set result [dict create]
      for {set index 0} {$index < [llength $words]} {incr index} {
        set name [lindex $words $index]
        if {$name in $flags} {
          dict set result $name 1
        } else {
          dict set result $name [lindex $words [incr index]]
        }
      }
      return $result
    }
    set grids [dict create]
    set straps {}
    set last_grid {}
    proc define_pdn_grid {args} {
      set opts [options $args {-macro -existing -default -grid_over_pg_pins -grid_over_boundary
        -connect_to_pads -bump}]
      set name [expr {[dict exists $opts -name] ? [dict get $opts -name] : "existing_grid"}]
      dict set ::grids $name [dict exists $opts -macro]
      set ::last_grid $name
    }
    proc add_pdn_stripe {args} {
      set opts [options $args {-followpins -extend_to_core_ring -extend_to_boundary -snap_to_grid
        -allow_out_of_core}]
      if {![dict exists $opts -grid]} {
        dict set opts -grid $::last_grid
      }
      lappend ::straps $opts
    }
    proc unknown {args} {}
  }
  $reader eval [list source $script]
  set grids [$reader eval {set grids}]
  set straps [$reader eval {set straps}]
  interp delete $reader

  set patterns {}
  foreach opts $straps {
    if {[dict get $opts -layer] ne $layer_name || [dict exists $opts -followpins]} {
      continue
    }
    set grid [dict get $opts -grid]
    if {![dict exists $grids $grid] || [dict get $grids $grid]} {
      error "macro pins: straps on $layer_name in grid '$grid' of $script, which is no core grid, cannot be foreseen"
    }
    if {[dict exists $opts -snap_to_grid]} {
      error "macro pins: straps on $layer_name snapped to tracks in $script cannot be foreseen"
    }
    set nets [expr {[dict exists $opts -nets] ? [llength [dict get $opts -nets]] : 2}]
    set width [expr {round([dict get $opts -width] * $dbu)}]
    set pitch [expr {round([dict get $opts -pitch] * $dbu)}]
    set offset [expr {[dict exists $opts -offset] ? round([dict get $opts -offset] * $dbu) : 0}]
    set spacing [expr {[dict exists $opts -spacing] ? round([dict get $opts -spacing] * $dbu) : 0}]
    if {$spacing == 0} {
      set spacing [expr {$pitch / $nets - $width}]
    }
    lappend patterns [list $width $spacing $pitch $offset $nets]
  }
  if {$patterns eq {}} {
    error "macro pins: $script draws no straps on $layer_name"
  }
  return $patterns
}

# List the foreseen straps near a span. The grid puts the centre of its first
# strap the offset away from the core's left edge, and the other nets of the
# set follow at width plus spacing. Straps that the grid adds in channels of
# rows between macros are not foreseen. They lie outside the row halo, and the
# check after the grid covers them.
proc straps_near {patterns core_low low high} {
  set straps {}
  foreach pattern $patterns {
    lassign $pattern width spacing pitch offset nets
    set start [expr {$core_low + $offset}]
    set set_width [expr {($nets - 1) * ($width + $spacing) + $width}]
    set first [expr {int(floor(double($low - $start - $set_width) / $pitch))}]
    set last [expr {int(ceil(double($high - $start + $width) / $pitch))}]
    for {set set_index $first} {$set_index <= $last} {incr set_index} {
      for {set net 0} {$net < $nets} {incr net} {
        set center [expr {$start + $set_index * $pitch + $net * ($width + $spacing)}]
        lappend straps [list [expr {$center - $width / 2}] [expr {$center + $width - $width / 2}]]
      }
    }
  }
  return $straps
}

# Move a macro with its placement blockages
proc move_macro {block inst dx dy dbu} {
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  set box [$inst getBBox]
  set x [expr {double([$box xMin] + $dx) / $dbu}]
  set y [expr {double([$box yMin] + $dy) / $dbu}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation [$inst getOrient] -exact
  $inst setPlacementStatus $status

  # Carry the placer's halo blockages along
  foreach blockage [$block getBlockages] {
    if {[$blockage getInstance] ne $inst} {
      continue
    }
    set area [$blockage getBBox]
    set moved [odb::dbBlockage_create $block [expr {[$area xMin] + $dx}] [expr {[$area yMin] + $dy}] \
      [expr {[$area xMax] + $dx}] [expr {[$area yMax] + $dy}] $inst]
    if {[$blockage isSoft]} {
      $moved setSoft
    }
    if {[$blockage getMaxDensity] > 0} {
      $moved setMaxDensity [$blockage getMaxDensity]
    }
    odb::dbBlockage_destroy $blockage
  }
}

# Test a shifted macro against its neighbours
proc keeps_room {inst box macros new_low new_high halo} {
  foreach other $macros {
    if {$other eq $inst} {
      continue
    }
    set other_box [$other getBBox]
    if {[$other_box yMin] >= [$box yMax] || [$other_box yMax] <= [$box yMin]} {
      continue
    }
    if {[$other_box xMin] >= [$box xMax]} {
      set old_gap [expr {[$other_box xMin] - [$box xMax]}]
      set new_gap [expr {[$other_box xMin] - $new_high}]
    } else {
      set old_gap [expr {[$box xMin] - [$other_box xMax]}]
      set new_gap [expr {$new_low - [$other_box xMax]}]
    }
    if {$new_gap < min($old_gap, $halo)} {
      return 0
    }
  }
  return 1
}

# Read the design
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

# Tell the two calls apart. The hook runs after the macro placer, where it
# places each macro, and again after the power grid, where it checks that
# placement against the straps drawn and blocks tracks.
set grid_built 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} && [llength [$net getSWires]] > 0} {
    set grid_built 1
    break
  }
}

if {!$grid_built} {
  # Place each macro so that its pin column lies midway between two tracks of
  # the layer above the pins, with every pin centred on a track of its own
  # layer. Where a track of the layer above crosses the 24 nm wide pins, the
  # router drops a via on each pin, and its minimum area patch reaches the
  # macro's rails just inside the column. The macro also moves by whole tracks
  # until the supply straps that the grid script will draw keep their spacing
  # to the outer track and the two inner tracks of the column.
  if {![info exists ::env(PDN_TCL)]} {
    error "macro pins: PDN_TCL is not set, so the supply straps cannot be foreseen"
  }
  set core [$block getCoreArea]
  set halo [expr {[info exists ::env(MACRO_PLACE_HALO)] ? round([lindex $::env(MACRO_PLACE_HALO) 0] * $dbu) : 0}]

  # Keep the narrower gap of MACRO_PIN_GAP where it is set. A placer halo
  # wider than that gap leaves each macro room to move off a strap.
  if {[info exists ::env(MACRO_PIN_GAP)]} {
    set halo [expr {round($::env(MACRO_PIN_GAP) * $dbu)}]
  }
  set patterns {}
  set moved 0
  set cleared 0
  foreach inst $macros {
    lassign [pin_column $inst] low high inward pin_layer_name
    set pin_layer [$tech findLayer $pin_layer_name]
    set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
    if {[$upper getDirection] ne "VERTICAL"} {
      error "macro pins: [$upper getName] above the pins of [$inst getName] does not run vertically"
    }
    lassign [[$block findTrackGrid $upper] getGridPatternX 0] upper_origin upper_count upper_step
    lassign [[$block findTrackGrid $pin_layer] getGridPatternY 0] pin_origin pin_count pin_step
    if {![dict exists $patterns [$upper getName]]} {
      dict set patterns [$upper getName] [grid_straps $::env(PDN_TCL) [$upper getName] $dbu]
    }
    set layer_patterns [dict get $patterns [$upper getName]]
    set width [$upper getWidth]

    # Try shifts by whole tracks, the smallest first
    set box [$inst getBBox]
    set center [expr {($low + $high) / 2}]
    set base [grid_shift $center $upper_origin $upper_step [expr {$upper_step / 2}]]
    set widest_pitch 0
    foreach pattern $layer_patterns {
      set widest_pitch [expr {max($widest_pitch, [lindex $pattern 2])}]
    }
    set reach [expr {$widest_pitch / $upper_step + 1}]
    set candidates {}
    for {set step_count -$reach} {$step_count <= $reach} {incr step_count} {
      set shift [expr {$base + $step_count * $upper_step}]
      lappend candidates [list [expr {abs($shift)}] $shift]
    }
    set dx {}
    foreach entry [lsort -integer -index 0 $candidates] {
      set candidate [lindex $entry 1]
      set new_low [expr {[$box xMin] + $candidate}]
      set new_high [expr {[$box xMax] + $candidate}]
      if {$new_low < [$core xMin] || $new_high > [$core xMax]} {
        continue
      }
      lassign [access_band [expr {$center + $candidate}] $inward $upper_step $width] band_low band_high
      set clear 1
      foreach strap [straps_near $layer_patterns [$core xMin] $band_low $band_high] {
        if {[strap_reaches $strap $upper $band_low $band_high]} {
          set clear 0
          break
        }
      }
      if {$clear && [keeps_room $inst $box $macros $new_low $new_high $halo]} {
        set dx $candidate
        break
      }
    }
    if {$dx eq {}} {
      error "macro pins: no shift within [expr {$reach * $upper_step}] dbu keeps the pin column of [$inst getName] clear of the supply straps"
    }

    # Centre the pins on the tracks of their own layer
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
        set first_pin [$iterm getBBox]
        break
      }
    }
    set dy [grid_shift [expr {([$first_pin yMin] + [$first_pin yMax]) / 2}] $pin_origin $pin_step 0]

    move_macro $block $inst $dx $dy $dbu
    incr moved
    if {$dx != $base} {
      incr cleared
    }
    puts [format "macro pins: %s %s moved by %d, %d nm%s" [$inst getName] [$inst getOrient] \
      [expr {$dx * 1000 / $dbu}] [expr {$dy * 1000 / $dbu}] [expr {$dx != $base ? ", clear of the supply straps" : ""}]]
    check_pins $inst [list $upper_origin $upper_step] [list $pin_origin $pin_step]
  }
  puts "macro pins: $moved macros placed for pin access, $cleared of them moved off a supply strap"
} else {
  # Collect the supply straps the grid drew
  set supply {}
  foreach net [$block getNets] {
    if {[$net getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach swire [$net getSWires] {
      foreach shape [$swire getWires] {
        if {![$shape isVia]} {
          lappend supply [list [[$shape getTechLayer] getName] [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]]
        }
      }
    }
  }

  set blocked 0
  set skipped 0
  foreach inst $macros {
    lassign [pin_column $inst] low high inward pin_layer_name
    set pin_layer [$tech findLayer $pin_layer_name]
    set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
    lassign [[$block findTrackGrid $upper] getGridPatternX 0] upper_origin upper_count upper_step
    lassign [[$block findTrackGrid $pin_layer] getGridPatternY 0] pin_origin pin_count pin_step
    check_pins $inst [list $upper_origin $upper_step] [list $pin_origin $pin_step]
    set box [$inst getBBox]

    # Stop on a strap over the pin column
    set straps {}
    foreach shape $supply {
      lassign $shape layer_name x_low y_low x_high y_high
      if {$layer_name eq [$upper getName] && $y_low < [$box yMax] && $y_high > [$box yMin]} {
        lappend straps [list $x_low $x_high]
        if {$x_low < $high && $x_high > $low} {
          error "macro pins: a supply strap at x $x_low to $x_high covers the pin column of [$inst getName]"
        }
      }
    }

    # Block the first and second track inside the column. A via on either
    # track has its minimum area patch stretched over the macro's rails. Each
    # block is half a wire wide, because at the full width the end-of-line
    # keep-out at its ends would reach 0.25 nm into the outer track.
    set center [expr {($low + $high) / 2}]
    set half_width [expr {[$upper getWidth] / 4}]
    foreach half_steps {1 3} {
      set track [expr {$center + $inward * $half_steps * $upper_step / 2}]
      set track_low [expr {$track - $half_width}]
      set track_high [expr {$track + $half_width}]
      set crowded 0
      foreach strap $straps {
        if {[strap_reaches $strap $upper $track_low $track_high]} {
          set crowded 1
        }
      }
      if {$crowded} {
        # Leave a track that a strap covers or crowds within its spacing
        incr skipped
        continue
      }
      # Inner track over the macro, closed to vias onto the pins
      odb::dbObstruction_create $block $upper $track_low [$box yMin] $track_high [$box yMax]
      incr blocked
    }
  }
  puts "macro pins: $blocked tracks blocked inside the pin columns of [llength $macros] macros, $skipped left to the straps that close them"
}
