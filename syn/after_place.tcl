# the reset net is buffered by now, so its paths are timed from here on
unset_path_exceptions -from [get_ports i_rst_n]

# From the clock tree on, clocks are propagated, and the neighbour's flops hang on the same tree
# as this piece. The minimum port delays therefore gain the insertion delay of a small tree at
# the fast corner (80 ps, as in the tagger's layout), so hold is not checked against a
# neighbour clocked at time zero.
set io_latency 80
set_input_delay -min [expr {20 + $io_latency}] -clock clk [all_inputs -no_clocks]
set_output_delay -min [expr {-20 - $io_latency}] -clock clk [all_outputs]
