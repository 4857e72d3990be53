source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# routed nets
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# worst slack per corner
proc worst_slack { delay scene args } {
  set path [lindex [find_timing_paths -path_delay $delay -scenes $scene \
    -sort_by_slack {*}$args] 0]
  if { $path == "" } {
    return none
  }
  return [sta::format_time [$path slack] 1]
}

foreach scene {WC BC} {
  puts $report "setup $scene [worst_slack max $scene]"
  puts $report "hold $scene [worst_slack min $scene]"
}
puts $report "hold_inputs BC [worst_slack min BC -from [all_inputs -no_clocks]]"
close $report

# worst paths for the log
foreach scene {WC BC} {
  report_checks -path_delay max -scenes $scene -fields {fanout}
  report_checks -path_delay min -scenes $scene
}
report_checks -path_delay min -scenes BC -from [all_inputs -no_clocks]
