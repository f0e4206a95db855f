# Timing constraints of ukv_top, in picoseconds for ASAP7

set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: the MAC and link core get 40% of the period each way
set input_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.4 * $clock_period}] $input_ports
set_input_delay -clock clk -min 20 $input_ports
set_output_delay -clock clk -max [expr {0.4 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Reset is distributed as a data net before placement
set_false_path -hold -from [get_ports rst_n]
