# LOAD
# The fake macros have one liberty view, which serves both corners.
define_corners WC BC
foreach lib $::env(STA_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(STA_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# The ports have no driving cell, so the unbuffered reset nets (rst and
# s_axil_aresetn, synchronous in every flop) are timed as ideal nets here.
# Their buffer trees and the real fanout delays come with placement.

proc unit_of {pin} {
  set name [get_full_name $pin]
  set slash [string last "/" $name]
  if {$slash < 0} {
    return "port"
  }
  return [unit_of_instance [string range $name 0 [expr {$slash - 1}]]]
}

# The unit is the first name of the instance path, cut at "/" in a
# hierarchical netlist and at "." in a flat one. Generate blocks (g_notice,
# g_stat) are skipped.
proc unit_of_instance {inst} {
  regsub {^g_[a-z]+[./]} $inst "" inst
  set cut -1
  foreach mark {"/" "."} {
    set at [string first $mark $inst]
    if {$at >= 0 && ($cut < 0 || $at < $cut)} {
      set cut $at
    }
  }
  if {$cut < 0} {
    return "top"
  }
  return [string range $inst 0 [expr {$cut - 1}]]
}

proc short_name {pin} {
  regsub -all {\$_[A-Z0-9_]+_/} [get_full_name $pin] "/" name
  return $name
}

# Cells between start and end
proc logic_depth {path_end} {
  set depth 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {$first} {
      set first 0
      continue
    }
    if {[string first "/" [get_full_name $pin]] >= 0 && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  return $depth
}

proc path_line {path_end} {
  set slack [get_property $path_end slack]
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set clock [get_full_name [get_property $path_end endpoint_clock]]
  return [format "%9.1f %5d  %-12s %-9s %-9s %s -> %s" $slack [logic_depth $path_end] $clock \
    [unit_of $start] [unit_of $end] [short_name $start] [short_name $end]]
}

set path_header [format "%9s %5s  %-12s %-9s %-9s %s" "slack/ps" "depth" "clock" "from" "to" "start -> end"]

# Worst of the paths found, one per path group (clock, or a set_max_delay).
proc worst_of {paths} {
  set worst ""
  foreach path_end $paths {
    if {$worst eq "" || [get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  return $worst
}

proc is_flop {ref} {
  return [expr {[string match "DFF*" $ref] || [string match "SDF*" $ref] ||
    [string match "DHL*" $ref] || [string match "DLL*" $ref] || [string match "ASYNC_DFF*" $ref]}]
}

# CELLS AND AREA
# Flops and macros keep their instance paths, so they are counted per unit.
# Gates are named by number in a flat netlist and are counted per unit only
# in a hierarchical one.
set cells 0
set cell_area 0.0
set macro_area 0.0
array set macros {}
array set unit_cells {}
array set unit_flops {}
array set unit_macros {}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set lib_cell [get_lib_cells -of_objects $inst]
  set area [get_property $lib_cell area]
  set ref [get_property $inst ref_name]
  set unit [unit_of_instance [get_full_name $inst]]
  foreach table {unit_cells unit_flops unit_macros} {
    if {![info exists ${table}($unit)]} {
      set ${table}($unit) 0
    }
  }
  if {[string match "fake*" $ref]} {
    if {![info exists macros($ref)]} {
      set macros($ref) 0
    }
    incr macros($ref)
    incr unit_macros($unit)
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    incr unit_cells($unit)
    if {[is_flop $ref]} {
      incr unit_flops($unit)
    }
    set cell_area [expr {$cell_area + $area}]
  }
}
set macro_count 0
foreach ref [array names macros] {
  incr macro_count $macros($ref)
}

puts ""
puts "Design $::env(STA_TOP), slow (WC) and fast (BC) corners, before placement"
puts ""
puts [format "%-24s %10d" "standard cells" $cells]
puts [format "%-24s %10d" "macros" $macro_count]
foreach ref [lsort [array names macros]] {
  puts [format "  %-22s %10d" $ref $macros($ref)]
}
puts [format "%-24s %10.1f um2" "standard cell area" $cell_area]
puts [format "%-24s %10.1f um2" "macro area" $macro_area]
puts [format "%-24s %10.1f um2" "total area" [expr {$cell_area + $macro_area}]]

puts ""
puts "Cells, flops and macros per unit (\"top\" holds the cells named by number):"
puts [format "%-12s %10s %10s %8s" "unit" "cells" "flops" "macros"]
foreach unit [lsort [array names unit_cells]] {
  puts [format "%-12s %10d %10d %8d" $unit $unit_cells($unit) $unit_flops($unit) $unit_macros($unit)]
}

# CONSTRAINT CHECK
puts ""
puts "Constraint check (unclocked flops, unconstrained endpoints, loops):"
check_setup -verbose -unconstrained_endpoints -no_clock -loops -multiple_clock

# SLACK PER CLOCK AND CORNER
puts ""
puts [format "%-12s %-6s %-6s %9s %11s %9s" "clock" "corner" "check" "wns/ps" "tns/ps" "failing"]
foreach corner {WC BC} {
  foreach check {setup hold} {
    set delay [expr {$check eq "setup" ? "max" : "min"}]
    foreach clock [get_clocks *] {
      set name [get_full_name $clock]
      set scene [get_scenes $corner]
      set worst [worst_of [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
        -to $clock]]
      if {$worst eq ""} {
        puts [format "%-12s %-6s %-6s %9s" $name $corner $check "none"]
        continue
      }
      set wns [get_property $worst slack]

      # A new search frees the paths of the previous one.
      set failing [find_timing_paths -path_delay $delay -scenes $scene -to $clock -slack_max 0 \
        -group_path_count 1000000 -endpoint_path_count 1]
      set tns 0.0
      set count 0
      foreach path_end $failing {
        set slack [get_property $path_end slack]
        if {$slack < 0} {
          set tns [expr {$tns + $slack}]
          incr count
        }
      }
      puts [format "%-12s %-6s %-6s %9.1f %11.1f %9d" $name $corner $check $wns $tns $count]
    }
  }
}

# WORST PATH PER CLOCK
foreach corner {WC BC} {
  foreach check {setup hold} {
    set delay [expr {$check eq "setup" ? "max" : "min"}]
    puts ""
    puts "Worst $check path per clock at $corner:"
    puts $path_header
    foreach clock [get_clocks *] {
      set worst [worst_of [find_timing_paths -path_delay $delay -scenes [get_scenes $corner] \
        -group_path_count 1 -to $clock]]
      if {$worst ne ""} {
        puts [path_line $worst]
      }
    }
  }
}

# WORST PATHS
puts ""
puts "Ten worst setup paths at WC:"
puts $path_header
set worst_paths [find_timing_paths -path_delay max -scenes [get_scenes WC] -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack]
foreach path_end [lrange $worst_paths 0 9] {
  puts [path_line $path_end]
}

# WORST PATH PER UNIT
# Every endpoint with its worst path, bucketed by the unit of the endpoint.
set endpoints [find_timing_paths -path_delay max -scenes [get_scenes WC] -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
array set unit_worst {}
array set unit_failing {}
foreach path_end $endpoints {
  set unit [unit_of [get_property $path_end endpoint]]
  if {![info exists unit_worst($unit)]} {
    set unit_worst($unit) $path_end
    set unit_failing($unit) 0
  }
  if {[get_property $path_end slack] < 0} {
    incr unit_failing($unit)
  }
}
puts ""
puts "Worst setup path per endpoint unit at WC (failing endpoints in brackets):"
puts $path_header
foreach unit [lsort [array names unit_worst]] {
  puts "[path_line $unit_worst($unit)]  \[$unit_failing($unit)\]"
}

# FULL REPORTS
set report_dir $::env(STA_REPORT_DIR)
foreach corner {WC BC} {
  set scene [get_scenes $corner]
  report_checks -path_delay max -scenes $scene -group_path_count 10 \
    -fields {fanout capacitance slew} -digits 1 > $report_dir/setup_paths_$corner.rpt
  report_checks -path_delay min -scenes $scene -group_path_count 10 \
    -fields {fanout capacitance slew} -digits 1 > $report_dir/hold_paths_$corner.rpt
  report_checks -path_delay max -scenes $scene -group_path_count 200 -endpoint_path_count 1 \
    -format end -digits 1 > $report_dir/setup_endpoints_$corner.rpt
  report_checks -path_delay min -scenes $scene -group_path_count 200 -endpoint_path_count 1 \
    -format end -digits 1 > $report_dir/hold_endpoints_$corner.rpt
}
