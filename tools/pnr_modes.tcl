# Timing modes of the top layout

# One virtual clock latency would span both corners, whose trees differ by some
# 200 ps on a die of this size. Each corner therefore gets a mode of its own,
# with the constraints of the loaded stage, so that the port clock follows that
# corner's tree.
if {[llength [get_modes]] == 1} {
  puts "pnr: a timing mode for each of WC and BC"
  set constraints [file join $::env(OBJECTS_DIR) modes.sdc]
  write_sdc -no_timestamp $constraints
  foreach corner {WC BC} {
    set_mode $corner
    read_sdc $constraints
    define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
    align_virtual_clocks -follow
  }
  set_scene WC

  # Report power at WC where the flow names no scene, which two scenes require
  foreach command {report_power report_power_metric} {
    rename $command ukv_$command
    proc $command {args} "
      if {\[lsearch -regexp \$args {^-(scene|corner)\$}\] < 0} {
        set args \[linsert \$args 0 -corner WC\]
      }
      ukv_$command {*}\$args
    "
  }

  # Propagate the clocks of both modes, because the flow propagates those of
  # the mode of commands alone
  rename set_propagated_clock ukv_set_propagated_clock
  proc set_propagated_clock {clocks} {
    foreach corner {BC WC} {
      set_scene $corner
      ukv_set_propagated_clock [all_clocks]
    }
  }
}
