source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# worst slack of each check at each corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set path_end [lindex [find_timing_paths -scenes $corner -path_delay $min_max -sort_by_slack] 0]
    if {$path_end ne ""} {
      puts $report "slack $corner $check [sta::format_time [$path_end slack] 2]"
    }
  }
}

# ports without delays, unclocked or unconstrained endpoints, loops
set setup_file $::env(REPORTS_DIR)/6_check_setup.rpt
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops \
  > $setup_file
set handle [open $setup_file r]
set findings 0
foreach line [split [read $handle] "\n"] {
  if {[string trim $line] ne ""} {
    incr findings
  }
}
close $handle
puts $report "setup_findings $findings"

puts $report "routed [design_is_routed]"
close $report
