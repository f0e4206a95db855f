# Detailed route hook for macro pin access

# Block the two M5 tracks just inside each RAM macro's pin column. Those tracks
# run over the macro, so the router could drop a via there and stretch its M4
# patch inward onto the macro's power rails, which left the shorts of the first
# top layout at two pins of u_val.u_cand_ram. The pins are then reached from
# outside the macro.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
lassign [[$block findTrackGrid $m5] getGridPatternX 0] m5_origin m5_count m5_step
set half_width [expr {[$m5 getWidth] / 2}]

set blocked 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]

  # Find the pin column and the side of the macro it lies on
  set left {}
  set right {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {$left eq {} || [$pin xMin] < $left} {
      set left [$pin xMin]
    }
    if {$right eq {} || [$pin xMax] > $right} {
      set right [$pin xMax]
    }
  }
  set center [expr {($left + $right) / 2}]
  set inward [expr {$center - [$box xMin] < [$box xMax] - $center ? 1 : -1}]

  # Cover the first and second track inside the column
  foreach half_steps {1 3} {
    set x [expr {$center + $inward * $half_steps * $m5_step / 2}]
    if {($x - $m5_origin) % $m5_step != 0} {
      error "macro access: [$inst getName] has its pin column off the M5 track grid"
    }
    odb::dbObstruction_create $block $m5 [expr {$x - $half_width}] [$box yMin] \
      [expr {$x + $half_width}] [$box yMax]
    incr blocked
  }
}
puts "macro access: $blocked M5 tracks blocked inside the pin columns"
