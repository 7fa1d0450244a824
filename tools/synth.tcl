# Unit and top synthesis

lassign $argv top out_dir sdc file_list threads mode
set defines [lrange $argv 6 end]
file mkdir $out_dir

# Read the cell and macro libraries, macros last
# Leave out the ICG*DC clock gates, which have more than twice the area of
# the plain ICGx* gates
set libs [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*DC*} {*}$libs

# Set the rules
set_thread_count $threads
set_design_rules -same_polarity -keep_macros
set_reset_inputs rst_ni

# Gate the clocks of registers that an enable holds
# Let gate enables read rst_ni. The constraints time rst_ni as a data input,
# so an enable that reads it is timed like any other, and the recovery of the
# flops behind such a gate is checked in the layout. Gates are not shut in
# reset (-shut_in_reset), because the flops clear through their reset pins.
# Put at most 16 bits behind a gate so that each gate drives its flops with no
# tree of its own. The gated flops then see the clock only one gate later than
# the rest, which keeps small the skew for the clock tree to balance and the
# hold buffers on paths into the gated flops. A gate has the area of two to
# three hold multiplexers, so sets under 4 bits keep their multiplexers.
set_clock_gating -min_bits 4 -max_bits 16

# Read the sources named by the file list
set root [file dirname [file dirname [file normalize $file_list]]]
set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend sources [file join $root $line]
}
close $handle

set read_options [list -top $top -include [file join $root rtl]]
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options {*}$sources
link_design $top
puts "synth: $top linked from [llength $sources] files"

if {$mode eq "elab"} {
  puts "synth: $top elaborated, not built"
  exit 0
}

# Build against the constraints
read_sdc $sdc
synthesize -stages $out_dir/stages
puts "synth: $top built"
write_hints $out_dir/hints
puts "synth: $top stages and hints for the equivalence check in $out_dir"

# Write the cheap reports first, then the ideal-clock paths and the netlist
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_worst_slack -max > $out_dir/worst_slack.txt
write_register_record -declared $out_dir/registers.tsv
puts "synth: $top figures in $out_dir"
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 3 > $out_dir/paths.txt
write_verilog $out_dir/$top.v
puts "synth: $top reports and netlist in $out_dir"
