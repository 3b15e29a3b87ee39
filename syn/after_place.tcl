# From the clock tree on, clocks are propagated. Port delays are read again relative to the clock
# at one flop of this design, since the flops of the neighbours sit on the same tree.
set flops [get_cells -quiet -filter "ref_name =~ DFF*" [all_registers -edge_triggered]]
set ::io_reference [lindex [get_pins -of_objects [lindex $flops 0] -filter "is_clock == 1"] 0]
read_sdc [file join [file dirname [info script]] constraint.sdc]

# the reset net is buffered by now, so its paths are timed from here on
unset_path_exceptions -from [get_ports i_rst_n]
