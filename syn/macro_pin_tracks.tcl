# M5 track block at the macro pins

# Block the M5 track that runs over each macro 24 nm inside its pin column. A
# via dropped there has its M4 enclosure stretched to the minimum area, and in a
# pin row beside a macro power rail the stretch shorts to that rail. The pins
# are then reached from the M5 track outside the macro, as the placement hook
# intends. The block is 12 nm wide, so that its spacing stays that of a plain
# wire, and it is added after the power grid, so that no stripe is cut by it.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set m5 [$tech findLayer M5]
set track_step [expr {round(0.048 * $dbu)}]
set half_width [expr {round(0.006 * $dbu)}]

set blocked 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]

  # Find the pin column and which side of the macro it is on
  set low ""
  set high ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {$low eq "" || [$pin xMin] < $low} {
      set low [$pin xMin]
    }
    if {$high eq "" || [$pin xMax] > $high} {
      set high [$pin xMax]
    }
  }
  set center [expr {($low + $high) / 2}]
  if {$low == [$box xMin]} {
    set track [expr {$center + $track_step / 2}]
  } elseif {$high == [$box xMax]} {
    set track [expr {$center - $track_step / 2}]
  } else {
    error "macro pins: [$inst getName] has no pin column on its left or right edge"
  }

  # Block that track over the height of the macro
  odb::dbObstruction_create $block $m5 [expr {$track - $half_width}] [$box yMin] \
    [expr {$track + $half_width}] [$box yMax]
  incr blocked
}
puts "macro pins: inner M5 track blocked at $blocked macros"
