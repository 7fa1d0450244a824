# Boundary budgets and timing repair after the clock tree

# Find the earliest and latest flop clock pins
# The earliest arrival over both corners is the one at BC and the latest the
# one at WC, so the hold and setup corners each get their own end of the tree.
set_propagated_clock [all_clocks]
set ::boundary_early_sink ""
set ::boundary_late_sink ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if { $early eq "" || $late eq "" } {
    continue
  }
  if { $::boundary_early_sink eq "" || $early < $early_arrival } {
    set ::boundary_early_sink [get_full_name $pin]
    set early_arrival $early
  }
  if { $::boundary_late_sink eq "" || $late > $late_arrival } {
    set ::boundary_late_sink [get_full_name $pin]
    set late_arrival $late
  }
}
if { $::boundary_early_sink eq "" } {
  error "post-CTS: the clock reaches no flop"
}
puts "post-CTS: earliest flop clock pin $::boundary_early_sink ($early_arrival ps)"
puts "post-CTS: latest flop clock pin $::boundary_late_sink ($late_arrival ps)"

# Count the port budgets from those pins
# Read the flow's copy of the constraints, because the clock tree step no
# longer has SDC_FILE.
log_cmd read_sdc [file join $::env(RESULTS_DIR) 1_2_yosys.sdc]
set_propagated_clock [all_clocks]

# Record the insertion delays of the tree at each corner
set boundary_file [file join $::env(REPORTS_DIR) 4_boundary.rpt]
set boundary [open $boundary_file w]
puts $boundary "early_sink $::boundary_early_sink $early_arrival"
puts $boundary "late_sink $::boundary_late_sink $late_arrival"
close $boundary
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner
  report_clock_latency -scenes $corner > [file join $::env(REPORTS_DIR) 4_clock_latency_$corner.rpt]
}

# Repair setup, then hold
# Allow hold buffers up to 60% of the cells, because the crossbar's inputs and
# outputs mostly end at link flops and take a few each.
repair_timing_helper -setup
repair_timing_helper -hold -max_buffer_percent 60

# Legalize the new buffers
detailed_placement
check_placement -verbose
