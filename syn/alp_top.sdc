# Alappuzha-TLB top constraints

# Clock
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]

# Keep the clock ideal before placement. Port budgets count from the ideal
# edge at both ends, so no clock tree delay may be credited to port paths.
set_clock_latency 0 [get_clocks clk]

# Port budgets
# The cores, the AXI subordinate, the check port and the APB manager launch
# and capture on clk_i. They are given 30% of the period on each side.
set port_budget_max [expr {0.3 * $clock_period}]
set input_budget_min 40
set output_budget_min -20

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay -max $port_budget_max -clock clk $data_inputs
set_input_delay -min $input_budget_min -clock clk $data_inputs
set_output_delay -max $port_budget_max -clock clk [all_outputs]
set_output_delay -min $output_budget_min -clock clk [all_outputs]

# Reset
# Time data pins only before placement. rst_ni is not buffered until the
# layout builds its tree, so its recovery and removal paths are timed there.
set_false_path -from [get_ports rst_ni]
