# Alappuzha-TLB unit layout constraints

# Clock
# The flow keeps the clock ideal until the tree is built and propagates it
# from then on.
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]

# Boundary budgets
# A unit laid out alone sees its neighbours through the budgets of the
# synthesis constraints. The maximum delays give 30% of the period to the
# neighbour's clock-to-output, logic and wire. The minimum delays are small,
# as for a neighbour with no logic at the boundary: data that may change 40 ps
# after the neighbour's edge at an input, and a hold requirement of 20 ps at
# an output.
set port_budget_max [expr {0.3 * $clock_period}]
set input_budget_min 40
set output_budget_min -20

# Inter-unit skew allowance
# On the chip the neighbour's flops hang from the same tree as this unit's, so
# its edge reaches them within the spread of this unit's own insertion delays,
# give or take the skew between the branches of the two units. The top-level
# tree must balance those branches to within 25 ps, about the skew that the
# tree of the largest unit reaches on its own. Each check takes the
# pessimistic end: inputs launch from the earliest flop of the tree less 25 ps
# for hold and from the latest plus 25 ps for setup, and outputs are captured
# at the opposite ends.
set boundary_skew 25

# Neighbour edge
# Until the tree exists the edge is ideal at both ends. After clock-tree
# synthesis the post-CTS hook names the flop clock pins with the earliest and
# the latest arrival (boundary_early_sink, boundary_late_sink) and reads this
# file again, so that every port delay counts from the arrival of the clock at
# one of those pins, at each corner. A latency on a clock could not do this,
# because one set of constraints serves both corners and the tree is about
# twice as slow at WC as at BC.
set early_reference {}
set late_reference {}
if { [info exists ::boundary_early_sink] } {
  set early_reference [list -reference_pin [get_pins $::boundary_early_sink]]
  set late_reference [list -reference_pin [get_pins $::boundary_late_sink]]
}

# Take every input but the clock, the reset included. The reset is buffered in
# layout like any other net, and its recovery and removal checks are timed
# against the same budgets.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# Launch inputs and capture outputs at the pessimistic end of the tree
set_input_delay -max [expr {$port_budget_max + $boundary_skew}] -clock clk {*}$late_reference $inputs
set_input_delay -min [expr {$input_budget_min - $boundary_skew}] -clock clk {*}$early_reference $inputs
set_output_delay -max [expr {$port_budget_max + $boundary_skew}] -clock clk {*}$early_reference [all_outputs]
set_output_delay -min [expr {$output_budget_min - $boundary_skew}] -clock clk {*}$late_reference [all_outputs]

# Port drive and load
# Drive each input from a small buffer and load each output with a few gate
# inputs, so that port nets are sized against a real neighbour.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]
