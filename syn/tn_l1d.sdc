# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clk_period 2604

# Port budgets as shares of the period
set in_max_share  0.30
set in_min_share  0.05
set out_max_share 0.30
set out_min_share 0.05

# CLOCKS
# Port delays count from a virtual clock of the same period, which stands for the registers of
# the unit on the other side. The layout flow gives it the latency of this unit's own clock
# tree, so that a budget is the share of the period between two like trees. Without that it has
# no latency, and every output then also pays for the tree that launches it.
create_clock -name clk_i -period $clk_period [get_ports clk_i]
create_clock -name clk_io -period $clk_period

# INPUTS
# The reset port is timed as a data input. Its paths to the asynchronous reset pins are left to
# the router's timing, once the reset tree has been buffered.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $in_max_share}] -clock clk_io $data_inputs
set_input_delay -min [expr {$clk_period * $in_min_share}] -clock clk_io $data_inputs

# OUTPUTS
set_output_delay -max [expr {$clk_period * $out_max_share}] -clock clk_io [all_outputs]
set_output_delay -min [expr {$clk_period * $out_min_share}] -clock clk_io [all_outputs]
