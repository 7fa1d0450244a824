# Worst paths between units

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Name the unit of an instance by its name
# Flops and macros keep the instance path of the RTL in their names, such as
# u_top.gen_slice[0].u_slice.u_miss.req_q. Generated gates carry no path and
# count as glue.
proc unit_of_instance { name } {
  set parts [split $name .]
  if { [lindex $parts 0] ne "u_top" } {
    return glue
  }
  foreach part [lrange $parts 1 end] {
    if { [string match u_* $part] } {
      return $part
    }
  }
  return glue
}

# Name the unit of a clock gate by the first flop that its gated clock reaches
# Clock gates have generated names. Follow the gated clock through at most
# a few tree buffers.
proc unit_of_gate { instance } {
  set drivers [get_pins -quiet $instance/GCLK]
  for { set depth 0 } { $depth < 6 && [llength $drivers] > 0 } { incr depth } {
    set next {}
    foreach net [get_nets -quiet -of_objects $drivers] {
      foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        set cell [get_cells -of_objects $load]
        set unit [unit_of_instance [get_full_name $cell]]
        if { $unit ne "glue" } {
          return $unit
        }
        lappend next {*}[get_pins -quiet -of_objects $cell -filter "direction == output"]
      }
    }
    set drivers $next
  }
  return glue
}

# Name the unit of a pin, or "port" for a top port
set gate_units [dict create]
proc unit_of_pin { pin } {
  global gate_units
  set name [get_full_name $pin]
  set slash [string last / $name]
  if { $slash < 0 } {
    return port
  }
  set instance [string range $name 0 [expr {$slash - 1}]]
  set unit [unit_of_instance $instance]
  if { $unit ne "glue" } {
    return $unit
  }
  if { ![dict exists $gate_units $instance] } {
    dict set gate_units $instance [unit_of_gate $instance]
  }
  return [dict get $gate_units $instance]
}

# Group the startpoints by unit
set starts [dict create]
foreach cell [all_registers -cells] {
  dict lappend starts [unit_of_instance [get_full_name $cell]] $cell
}
dict lappend starts port {*}[all_inputs -no_clocks]
foreach unit [lsort [dict keys $starts]] {
  puts "unit paths: $unit has [llength [dict get $starts $unit]] startpoints"
}

# Keep the worst path from each unit into each other unit
proc worst_between { starts delay scene } {
  set worst [dict create]
  dict for {from points} $starts {
    if { $from eq "glue" } {
      continue
    }
    set ends [find_timing_paths -from $points -path_delay $delay -scenes $scene \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    foreach end $ends {
      set to [unit_of_pin [$end endpoint]]
      if { $to eq $from } {
        continue
      }
      set slack [$end slack]
      set key "$from $to"
      if { ![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0] } {
        dict set worst $key [list $slack [get_full_name [$end startpoint]] [get_full_name [$end endpoint]]]
      }
    }
  }
  return $worst
}

# Write one line per pair of units, worst first
set report_file [file join $::env(REPORTS_DIR) 6_unit_paths.rpt]
set report [open $report_file w]
foreach {delay scene label} {max WC setup min BC hold} {
  set worst [worst_between $starts $delay $scene]
  set rows {}
  dict for {key value} $worst {
    lappend rows [concat $key $value]
  }
  puts $report "# $label at $scene: from to slack_ps startpoint endpoint"
  set shown 0
  foreach row [lsort -real -index 2 $rows] {
    lassign $row from to slack first last
    set line [format "%-6s %-14s %-14s %9s %s %s" $label $from $to \
      [sta::format_time $slack 1] $first $last]
    puts $report $line
    if { $shown < 3 && $from ne "port" && $to ne "port" } {
      puts "unit paths: $line"
      incr shown
    }
  }
  puts "unit paths: $label at $scene, [llength $rows] pairs of units"
}
close $report
puts "unit paths: figures in $report_file"
