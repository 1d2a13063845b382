# worst slack by corner and the wiring faults of the routed design
set signoff [open $::env(REPORTS_DIR)/signoff.txt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst none
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst ne "none"} {
      set worst [format %.1f $worst]
    }
    puts $signoff "$check $corner $worst"
  }
}

puts $signoff "wiring_faults [check_wiring]"
close $signoff
