source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] port_paths.tcl]
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# The port delays of the layout are replaced by those of the constraints as they now stand, read
# as after placement, so a routed piece can be checked against changed budgets without a new run.
set syn_dir [file dirname [file normalize [info script]]]
if {[info exists ::env(RETIME_SYN)]} {
  set syn_dir $::env(RETIME_SYN)
}
source [file join $syn_dir after_place.tcl]
set_propagated_clock [all_clocks]

set out_file [file join $::env(REPORTS_DIR) retime.txt]
if {[info exists ::env(RETIME_OUT)]} {
  set out_file $::env(RETIME_OUT)
}
set out [open $out_file w]

foreach {key check scene} {setup_wc max WC hold_wc min WC setup_bc max BC hold_bc min BC} {
  set path [lindex [find_timing_paths -path_delay $check -scenes $scene -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack] 0]
  puts $out [format "%s %.1f %s %s" $key [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Worst WC setup path of each port, by port name without its index: slack, then the arrival at
# the start and at the end of the path. For an input the difference is the share this piece takes
# behind the port, for an output the share it takes ahead of it.
array set worst {}
foreach port [get_ports -quiet *] {
  set name [get_full_name $port]
  if {$name eq "i_clk"} {
    continue
  }
  set path [worst_port_path $port]
  if {$path eq ""} {
    continue
  }
  set base [regsub {\[.*} $name {}]
  set slack [get_property $path slack]
  if {![info exists worst($base)] || $slack < [lindex $worst($base) 0]} {
    set points [get_property $path points]
    set worst($base) [list $slack $name [get_property [lindex $points 0] arrival] \
      [get_property [lindex $points end] arrival] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}
foreach base [lsort [array names worst]] {
  lassign $worst($base) slack name first last start end
  puts $out [format "port %s %.1f %.1f %.1f %s %s" $name $slack $first $last $start $end]
}
close $out

report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 -digits 1 \
  >> $out_file
