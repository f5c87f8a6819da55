# CLOCKS
# The ports are timed against a virtual clock whose source latency stands for the clock trees of
# the neighbouring blocks, taken to be like this block's own (0.7 to 1.0 ns in the reduced
# build). clk carries the same latency as an ideal clock, so port paths are unchanged until the
# tree is built and its propagated latency takes over.
set period 2780
set tree_latency 850
create_clock -name clk -period $period [get_ports clk]
create_clock -name clk_ports -period $period
set_clock_latency $tree_latency [get_clocks clk]
set_clock_latency -source $tree_latency [get_clocks clk_ports]
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# INPUTS
# Neighbouring blocks are taken to drive from a flop and to spend 40% of the period outside
# this block, with the earliest change 50 ps after the edge.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.4 * $period}] -clock clk_ports $data_inputs
set_input_delay -min 50 -clock clk_ports $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# OUTPUTS
# The receiver likewise needs 40% of the period, and its hold time is taken as zero.
set_output_delay -max [expr {0.4 * $period}] -clock clk_ports [all_outputs]
set_output_delay -min 0 -clock clk_ports [all_outputs]
set_load 2.0 [all_outputs]

# EXCEPTIONS
# The die number is held stable while rst_n is high (Interface, top-level ports), so it changes
# only during reset, and its paths are left untimed in both directions.
set_false_path -from [get_ports die_id*]
