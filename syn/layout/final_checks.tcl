# Final layout checks

set checks_file [file join $::env(REPORTS_DIR) 6_layout_checks.rpt]
set checks [open $checks_file w]

# Take the worst slack of one check kind in one scene
proc worst_slack_in { scene delay } {
  set path_ends [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    return none
  }
  return [sta::format_time [[[lindex $path_ends 0] path] slack] 1]
}

# Record setup and hold at both corners
puts $checks "setup_wns_ps WC [worst_slack_in WC max]"
puts $checks "hold_wns_ps BC [worst_slack_in BC min]"
puts $checks "setup_wns_ps BC [worst_slack_in BC max]"
puts $checks "hold_wns_ps WC [worst_slack_in WC min]"

# Count signal nets that have pins to join but no wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $checks "signal_nets $signal_nets"
puts $checks "unrouted_nets $unrouted"

# Record the core size
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $checks [format "core_area_um2 %.1f" $core_area]
close $checks

# Keep the insertion delays of the routed tree
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner > [file join $::env(REPORTS_DIR) 6_clock_latency_$corner.rpt]
}

# Keep the worst paths of each corner beside the figures
set paths_file [file join $::env(REPORTS_DIR) 6_layout_paths.rpt]
report_checks -path_delay max -scenes WC -group_path_count 5 -format end > $paths_file
report_checks -path_delay min -scenes BC -group_path_count 5 -format end >> $paths_file
report_checks -path_delay max -scenes BC -group_path_count 5 -format end >> $paths_file
report_checks -path_delay min -scenes WC -group_path_count 5 -format end >> $paths_file
report_checks -path_delay max -scenes WC -fields {slew cap fanout} >> $paths_file
report_checks -path_delay min -scenes BC -fields {slew cap fanout} >> $paths_file
report_check_types -recovery -removal -violators >> $paths_file
puts "final checks: figures in $checks_file, paths in $paths_file"
