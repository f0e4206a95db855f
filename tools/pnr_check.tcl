# Sign-off check of one layout

if {[llength $argv] != 2} {
  puts stderr "usage: tclsh pnr_check.tcl WORK_HOME DESIGN_NAME"
  exit 2
}
lassign $argv work_home design
set reports $work_home/reports/asap7/$design/base
set logs $work_home/logs/asap7/$design/base
set failed 0

proc fail {text} {
  puts "pnr: FAIL $text"
  set ::failed 1
}

# Read the figures the final report hook wrote
set figures [dict create]
if {[catch {open $reports/signoff.txt r} handle]} {
  fail "no sign-off figures in $reports"
} else {
  while {[gets $handle line] >= 0} {
    if {[llength $line] == 2} {
      dict set figures {*}$line
    }
  }
  close $handle
}

# Read the router's violation count
if {[catch {open $logs/5_2_route.json r} handle]} {
  fail "no detailed route metrics in $logs"
} else {
  set text [read $handle]
  close $handle
  if {[regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $text -> count]} {
    dict set figures route_violations $count
  } else {
    fail "the router's violation count is missing"
  }
}

# Check each figure against its limit
foreach {name limit} {wiring_faults 0 route_violations 0} {
  if {![dict exists $figures $name]} {
    fail "$name is missing"
  } elseif {[dict get $figures $name] > $limit} {
    fail "$name is [dict get $figures $name]"
  } else {
    puts "pnr: $name [dict get $figures $name]"
  }
}
foreach corner {WC BC} {
  foreach check {setup hold} {
    set name ${check}_ws_$corner
    if {![dict exists $figures $name] || ![string is double -strict [dict get $figures $name]]} {
      fail "$name is missing"
    } elseif {[dict get $figures $name] < 0} {
      fail "$name is [dict get $figures $name] ps"
    } else {
      puts [format "pnr: %s %.1f ps" $name [dict get $figures $name]]
    }
  }
}
exit $failed
