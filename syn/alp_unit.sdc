# Alappuzha-TLB unit constraints

# Clock
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]

# Keep the clock ideal before placement. Port budgets count from the ideal
# edge at both ends, so no clock tree delay may be credited to port paths.
set_clock_latency 0 [get_clocks clk]

# Boundary budgets
# A unit synthesized alone sees its neighbours through these budgets. Every
# unit port is taken to spend 30% of the period outside the unit, which
# covers a neighbour's clock-to-output and the wire between the two units.
set port_budget_max [expr {0.3 * $clock_period}]
set input_budget_min 40
set output_budget_min -20

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay -max $port_budget_max -clock clk $data_inputs
set_input_delay -min $input_budget_min -clock clk $data_inputs
set_output_delay -max $port_budget_max -clock clk [all_outputs]
set_output_delay -min $output_budget_min -clock clk [all_outputs]

# Reset
# rst_ni is released synchronously to clk_i, so it has the budgets of a
# data input. The paths on which the logic reads it (lookup readies, pops and
# grants, the walk step valid) are timed from these.
set_input_delay -max $port_budget_max -clock clk [get_ports rst_ni]
set_input_delay -min $input_budget_min -clock clk [get_ports rst_ni]

# Leave the recovery and removal checks of the flops to the layout, which
# times them once it has buffered rst_ni. The checks are disabled on the flop
# cell rather than cut by a false path to its reset pins, because synthesis
# builds almost no clock gates where a false path names register pins. This
# covers every instance of the cell, and rst_ni is the only net that reaches
# its RESETN and SETN pins.
set_disable_timing -from CLK -to RESETN [get_lib_cells */DFFASRHQNx1_ASAP7_75t_R]
set_disable_timing -from CLK -to SETN [get_lib_cells */DFFASRHQNx1_ASAP7_75t_R]
