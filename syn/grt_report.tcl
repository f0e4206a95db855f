# Global route hook of the top layout

# Record the slack of each corner on global route wires, which is the last
# timing when detailed routing stops
set handle [open $::env(REPORTS_DIR)/grt_slack.txt w]
foreach scene [get_scenes] {
  set corner [get_name $scene]
  puts $handle "setup_ws_$corner [worst_slack -max -corner $corner]"
  puts $handle "hold_ws_$corner [worst_slack -min -corner $corner]"
}
close $handle

# Write the outline of every macro, to place the router's violations
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set handle [open $::env(REPORTS_DIR)/macros.txt w]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    set box [$inst getBBox]
    puts $handle [format "%s %s %.3f %.3f %.3f %.3f" [$inst getName] [[$inst getMaster] getName] \
      [expr {double([$box xMin]) / $units}] [expr {double([$box yMin]) / $units}] \
      [expr {double([$box xMax]) / $units}] [expr {double([$box yMax]) / $units}]]
  }
}
close $handle
