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

# CELLS AND AREA
# Flops and macros keep their instance path in a flat netlist (u_map.crc_reg),
# while gates are named by number. In a hierarchical netlist every cell sits
# below its unit (u_map/...). Either way the name gives the unit of an endpoint.
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set unit_cells [dict create]
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  if {[regexp {^(?:g_[a-z]+\.)?(u_[a-z_]+)[./]} [get_full_name $inst] -> unit]} {
    dict lappend unit_cells $unit $inst
  }
  set area [get_property [get_lib_cells -of_objects $inst] area]
  if {[string match "fake*" [get_property $inst ref_name]]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts [format "Design %s: %d standard cells (%.1f um2), %d macros (%.1f um2), %.1f um2 in all" \
  $::env(STA_TOP) $cells $cell_area $macros $macro_area [expr {$cell_area + $macro_area}]]

# CONSTRAINT CHECK
check_setup -verbose -unconstrained_endpoints -no_clock -loops -multiple_clock

# SLACK INTO EACH CLOCK
# The crossing bound between the clocks is its own path group ("path delay"),
# listed under the clock that captures it.
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    foreach clock [all_clocks] {
      puts "\nslack $corner $check [get_name $clock]"
      report_checks -path_delay $delay -scenes [get_scenes $corner] -to $clock -format slack_only -digits 1
    }
    set failing [find_timing_paths -path_delay $delay -scenes [get_scenes $corner] -slack_max -0.05 \
      -group_path_count 1000000 -endpoint_path_count 1]
    puts "\n[llength $failing] failing $check endpoints at $corner"
  }
}
report_tns -digits 1
report_tns -min -digits 1

# WORST PATHS
puts "\nTen worst setup endpoints of each path group at WC:"
report_checks -path_delay max -scenes [get_scenes WC] -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -format summary -digits 1

set report_dir $::env(STA_REPORT_DIR)
file delete $report_dir/unit_paths_WC.rpt
foreach unit {u_csr u_tbase u_rpt u_notice u_ctx u_ctx_arb u_dba u_plan u_map u_brx u_range u_mon u_stat} {
  if {[dict exists $unit_cells $unit]} {
    set endpoints [dict get $unit_cells $unit]
    puts "\nWorst setup path into $unit at WC:"
    report_checks -path_delay max -scenes [get_scenes WC] -to $endpoints -format summary -digits 1
    report_checks -path_delay max -scenes [get_scenes WC] -to $endpoints -digits 1 >> $report_dir/unit_paths_WC.rpt
  }
}

# FULL REPORTS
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
