# Timing modes of the layout flow

# Give each corner a timing mode of its own, in place of the flow's corners of
# one mode. laypnr keeps one latency of a virtual clock per mode (LPN-0102), so
# with both corners in one mode the port clock took its early edge from the BC
# tree and its late edge from the WC tree. That asked some 100 ps of hold
# padding of every output at BC and of every input at WC, and on the whole die,
# whose trees differ by some 200 ps, twice that.
if {[file exists $::env(PLATFORM_DIR)/liberty_suppressions.tcl]} {
  source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
}
set ::pnr_corners $::env(CORNERS)

# Read the libraries of all corners once, slow corner first
set pnr_files {}
foreach pnr_corner $::pnr_corners {
  foreach pnr_file $::env(${pnr_corner}_LIB_FILES) {
    if {[lsearch -exact $pnr_files $pnr_file] < 0} {
      lappend pnr_files $pnr_file
      read_liberty $pnr_file
    }
  }
}

# Define a mode and a scene for each corner
foreach pnr_corner $::pnr_corners {
  set_mode $pnr_corner
  define_scene $pnr_corner -mode $pnr_corner -liberty $::env(${pnr_corner}_LIB_FILES)
}
puts "pnr: one timing mode for each of the corners $::pnr_corners"

# Keep the flow's library step from reading the libraries again
set ::pnr_lib_files [expr {[info exists ::env(LIB_FILES)] ? $::env(LIB_FILES) : ""}]
set ::env(CORNERS) ""
set ::env(LIB_FILES) ""

# Read the constraints into every mode and keep each mode's port clock on its
# own tree, then give the flow its corners back with the slow one in front
if {[info commands read_sdc_one_mode] eq ""} {
  rename read_sdc read_sdc_one_mode
}
proc read_sdc {args} {
  foreach corner $::pnr_corners {
    set_mode $corner
    read_sdc_one_mode {*}$args
    align_virtual_clocks -follow
  }
  set_scene [lindex $::pnr_corners 0]
  set ::env(CORNERS) $::pnr_corners
  set ::env(LIB_FILES) $::pnr_lib_files
}

# Propagate the clocks of every mode. The flow's own call reaches only the mode
# of commands, which left the other corner on ideal clocks for the repair after
# the clock tree.
if {[info commands set_propagated_clock_one_mode] eq ""} {
  rename set_propagated_clock set_propagated_clock_one_mode
}
proc set_propagated_clock {args} {
  foreach corner $::pnr_corners {
    set_mode $corner
    set_propagated_clock_one_mode [all_clocks]
  }
  set_scene [lindex $::pnr_corners 0]
}
