# WORST SLACK PER CORNER AND CLOCK
# The flow's own summary merges the corners, so each is reported here from
# the final database with the same parasitics.
set report_file [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach corner $::env(CORNERS) {
  foreach check {setup hold} {
    set delay [expr {$check eq "setup" ? "max" : "min"}]
    foreach clock [all_clocks] {
      set clock_name [get_full_name $clock]
      # One path per path group, so the worst is picked from the list.
      set path ""
      foreach path_end [find_timing_paths -path_delay $delay -scenes [get_scenes $corner] \
        -to $clock -group_path_count 1 -endpoint_path_count 1] {
        if {$path eq "" || [get_property $path_end slack] < [get_property $path slack]} {
          set path $path_end
        }
      }
      if {$path eq ""} {
        puts $report_file "slack $corner $check $clock_name none"
        continue
      }
      puts $report_file [format "slack %s %s %s %.1f %s %s" $corner $check $clock_name \
        [get_property $path slack] [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# UNROUTED NETS
# Signal nets with two or more pins and no wire.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report_file "unrouted $unrouted"

close $report_file
