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
# after the edge at an input, and a hold requirement of 20 ps at an output.
# Port delays count from the ideal clock edge. After the tree is built an
# input path gains the insertion delay of its capture flop and an output path
# loses that of its launch flop. Neighbours hang from the same balanced tree,
# so a path across a boundary loses at one end what it gains at the other.
# For hold the same edge makes every input that ends at a flop need buffers,
# which the flow adds.
set port_budget_max [expr {0.3 * $clock_period}]
set input_budget_min 40
set output_budget_min -20

# Take every input but the clock, the reset included. The reset is buffered in
# layout like any other net, and its recovery and removal checks are timed
# against the same budgets.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $port_budget_max -clock clk $inputs
set_input_delay -min $input_budget_min -clock clk $inputs
set_output_delay -max $port_budget_max -clock clk [all_outputs]
set_output_delay -min $output_budget_min -clock clk [all_outputs]

# Port drive and load
# Drive each input from a small buffer and load each output with a few gate
# inputs, so that port nets are sized against a real neighbour.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]
