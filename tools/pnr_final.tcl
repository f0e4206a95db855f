# Final report hook of the layout flow

# Count opens and dead ends in the routed wiring
set wiring_faults [check_wiring]
puts "pnr: $wiring_faults wiring faults"

# Record them with the worst setup and hold slack of each corner
set handle [open $::env(REPORTS_DIR)/signoff.txt w]
puts $handle "wiring_faults $wiring_faults"
foreach scene [get_scenes] {
  set corner [get_name $scene]
  puts $handle "setup_ws_$corner [worst_slack -max -corner $corner]"
  puts $handle "hold_ws_$corner [worst_slack -min -corner $corner]"
}
close $handle
