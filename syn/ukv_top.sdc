# Timing constraints of ukv_top and its units, in picoseconds for ASAP7

set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against a virtual clock that stands for the clock at the
# neighbour's registers, so that its latency follows this block's own tree
create_clock -name clk_port -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]

# Hold is checked on one clock edge, so it carries no period jitter
set_clock_uncertainty -hold 10 [get_clocks {clk clk_port}]

# Port budgets: the MAC, the link core or the neighbouring unit gets 40% of the
# period each way
set input_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_port -max [expr {0.4 * $clock_period}] $input_ports
set_input_delay -clock clk_port -min 20 $input_ports
set_output_delay -clock clk_port -max [expr {0.4 * $clock_period}] [all_outputs]
set_output_delay -clock clk_port -min 0 [all_outputs]
