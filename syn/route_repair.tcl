# Route repair

# Read the nets named in a violation report
proc violation_nets {report} {
  set nets {}
  if {![file exists $report]} {
    return $nets
  }
  set file [open $report r]
  foreach line [split [read $file] "\n"] {
    if {[regexp {^\s*srcs:(.*)$} $line -> sources]} {
      foreach source $sources {
        if {[string match "net:*" $source]} {
          lappend nets [string range $source 4 end]
        }
      }
    }
  }
  close $file
  return [lsort -unique $nets]
}

# Route the nets of each violation again from scratch, a few rounds. Two
# macro pins that rise on the same M5 track just outside a pin column can
# leave their M5 line ends facing too close, and a further call of the
# detailed router on the same wires keeps them. Without their wires, the two
# nets are routed again beside the rest, one after the other.
set report $::env(REPORTS_DIR)/5_route_drc.rpt
set block [ord::get_db_block]
set rounds [expr {[info exists ::env(ROUTE_REPAIR_ROUNDS)] ? $::env(ROUTE_REPAIR_ROUNDS) : 3}]
for {set round 1} {$round <= $rounds} {incr round} {
  set names [violation_nets $report]
  if {$names eq {}} {
    break
  }

  # Drop the wires of the nets in violation
  set dropped 0
  foreach name $names {
    set net [$block findNet $name]
    if {$net eq "NULL" || [$net isSpecial]} {
      continue
    }
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      odb::dbWire_destroy $wire
      incr dropped
    }
  }
  if {$dropped == 0} {
    puts "route repair: no wire to drop among the nets in violation {$names}"
    break
  }
  puts "route repair: round $round, routing $dropped nets again: $names"
  file copy -force $report $report-before-repair-$round.rpt
  detailed_route {*}$::all_args
}
puts "route repair: [llength [violation_nets $report]] nets left in violations"
