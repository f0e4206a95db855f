# Synthesis at the slow corner

# Read the arguments as option and value pairs
array set option {
  -top ""
  -out ""
  -sdc ""
  -threads 1
  -mem_max_bits 4096
  -paths 20
  -groups 12
  -stages ""
}
set libraries {}
set macro_libraries {}
set file_lists {}
set sources {}
set parameters {}
set dont_use {}
foreach {name value} $argv {
  switch -- $name {
    -lib { lappend libraries $value }
    -macro_lib { lappend macro_libraries $value }
    -f { lappend file_lists $value }
    -source { lappend sources $value }
    -param { lappend parameters $value }
    -dont_use { lappend dont_use $value }
    default {
      if {![info exists option($name)]} {
        error "synth.tcl: unknown option $name"
      }
      set option($name) $value
    }
  }
}
foreach name {-top -out -sdc} {
  if {$option($name) eq ""} {
    error "synth.tcl: $name is missing"
  }
}
if {[llength $file_lists] + [llength $sources] == 0} {
  error "synth.tcl: no sources"
}

# Expand the file lists, with -f nesting and -G parameters
proc read_file_list {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  regsub -all -line {//.*$} $text "" text
  regsub -all -line {#.*$} $text "" text
  set files {}
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend files {*}[read_file_list [lindex $words $index]]
    } elseif {[string match -G* $word]} {
      lappend ::parameters [string range $word 2 end]
    } else {
      lappend files $word
    }
  }
  return $files
}
foreach list $file_lists {
  lappend sources {*}[read_file_list $list]
}
file mkdir $option(-out)
set top $option(-top)
puts "synth: $top, [llength $sources] source files, parameters {$parameters}"

# Read the cells, with the macros last so that the cells set the units
set_thread_count $option(-threads)
read_liberty {*}$libraries
if {[llength $macro_libraries] > 0} {
  read_liberty {*}$macro_libraries
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# Read the design and its constraints
set rtl_options [list -top $top]
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources
set_memory_limit $option(-mem_max_bits)

# Keep every register in the polarity of the RTL, which the equivalence check needs
set_design_rules -same_polarity
read_sdc $option(-sdc)

# Build the netlist
puts "synth: synthesizing $top"
if {$option(-stages) ne ""} {
  synthesize -stages $option(-stages)
} else {
  synthesize
}
write_netlist $option(-out)/$top.v

# Write the reports
puts "synth: writing reports to $option(-out)"
report_results > $option(-out)/results.txt
report_estimate -path_count 4 > $option(-out)/estimate.txt
report_checks -path_count $option(-paths) > $option(-out)/paths.txt
report_checks -path_count 100000 -slack_max 0 -format end > $option(-out)/failing_ends.txt
report_cell_usage > $option(-out)/cells.txt
report_memories > $option(-out)/memories.txt

# Report the worst path into each failing register, with bit indexes folded
set handle [open $option(-out)/failing_ends.txt r]
set groups {}
while {[gets $handle line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack startpoint]} {
    continue
  }
  regsub -all {\[[0-9]+\]} $endpoint {[*]} group
  regsub {\$.*$} $group {} group
  regsub -all {\[[0-9]+\]} $startpoint {[*]} start_group
  regsub {\$.*$} $start_group {} start_group
  set key "$start_group -> $group"
  if {![dict exists $groups $key] && [dict size $groups] < $option(-groups)} {
    dict set groups $key $endpoint
  }
}
close $handle
set summary [open $option(-out)/failing_groups.txt w]
foreach key [dict keys $groups] {
  puts $summary $key
}
close $summary
close [open $option(-out)/group_paths.txt w]
foreach key [dict keys $groups] {
  set endpoint [dict get $groups $key]
  if {[string match */* $endpoint]} {
    report_checks -to [get_pins $endpoint] >> $option(-out)/group_paths.txt
  } else {
    report_checks -to [get_ports $endpoint] >> $option(-out)/group_paths.txt
  }
}
puts "synth: [dict size $groups] failing path groups"

# Print the summary
report_results
report_wns
report_tns
